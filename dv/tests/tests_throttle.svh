// MESSAGE-RATE THROTTLE

localparam int TMPL_NO_FIELDS = 7;   // 20-byte payload without late fields, committed on its ARM

// Sessions 0 to n-1 with the model on from before their opens, and the tick shortened unless the
// reset value is asked for
task automatic thr_env(int n, bit speculative, int tick = 64, bit with_host = 1'b0);
  throttle_on();
  sb.keep_frames = 1'b1;
  if (with_host) host_rings_setup(4, 4, 10, DMA_TX_RING);
  setup_sessions(n, speculative, 32'h6000_0000, 1'b0);
  for (int s = 0; s < n; s++) template_must_load(s, TMPL_NO_FIELDS, order_template(20));
  if (tick != THR_TICK_RESET) thr_tick_write(tick);
endtask

// The write is made early in a tick of the reset value, so the counter is below 64 when it applies
// and the tick keeps its phase from rst. test-top-thr-tick-lowered writes below the count instead.
task automatic thr_tick_write(int tick);
  while ((edge_count - thr_rst_edge) % THR_TICK_RESET < 2 || (edge_count - thr_rst_edge) % THR_TICK_RESET > 40) @(negedge clk);
  axil.write_ok(REG_THR_TICK_CYCLES, tick);
endtask

task automatic wait_until(longint e);
  while (edge_count < e) @(negedge clk);
endtask

// Until the scoreboard has given the ARM its order id
task automatic wait_numbered(mst_strat_beat b);
  wait_beat(b);
  repeat (4) begin
    if (b.order_id >= 0) return;
    @(negedge clk);
  end
  if (b.order_id < 0) tb_error("ARM accepted but never numbered by the scoreboard");
endtask

// A beat aimed at an edge must be taken on it, or the case it builds is not the one intended
task automatic thr_aimed(mst_strat_beat b, longint at_edge, string what);
  wait_numbered(b);
  if (b.accepted_edge != at_edge) tb_error($sformatf("%s: beat accepted on edge %0d, aimed at %0d", what, b.accepted_edge, at_edge));
endtask

// Lets the model catch up with the wire once every order has been judged
task automatic thr_settle();
  drain(100);
  throttle_advance(edge_count - 64);
endtask

// The model's outcome of an ARM, which the case was built to reach. The engine's status is
// judged against the model separately, on every ARM.
function automatic void thr_expect(mst_strat_beat b, thr_result_t want, string what);
  thr_result_t got;
  got = sb.thr.result(b.arm_serial);
  if (got != want) tb_error($sformatf("%s: order id %0d is %s in the model, the case needs %s", what, b.order_id, got.name(), want.name()));
endfunction

function automatic bit tag_free(bit [1:0] tag);
  return sb.open_order[tag] == null && !tag_in_driver(tag);
endfunction

task automatic wait_tag_idle(bit [1:0] tag, int timeout = 4000);
  repeat (timeout) begin
    if (tag_free(tag)) return;
    @(negedge clk);
  end
  tb_error($sformatf("tag %0d still busy after %0d edges", tag, timeout));
endtask

// WIRE COUNTS

// Good frames of session s with new data (orders and first transmissions of host segments) whose
// start word left in [lo, hi]
function automatic int thr_frames(int s, longint lo, longint hi, bit hosts_only = 1'b0);
  int n;
  bit [31:0] seen[$];
  n = 0;
  foreach (sb.kept[i]) begin
    parsed_t p;
    bit repeated;
    if (sb.kept[i].status != FRAME_GOOD) continue;
    p = parse_frame(sb.kept[i].without_fcs());
    if (!p.ok || sb.session_of(p) != s || p.payload_len == 0) continue;
    repeated = 1'b0;
    foreach (seen[k]) if (seen[k] == p.h.seq) repeated = 1'b1;
    seen.push_back(p.h.seq);
    if (repeated || sb.kept[i].start_edge < lo || sb.kept[i].start_edge > hi) continue;
    if (hosts_only && p.payload_len == 20) continue;
    n++;
  end
  return n;
endfunction

// No token is ever made: from an edge on which the session's level is known, the good frames
// started by every later edge never outnumber that level and the tokens that the model made
// available since, or with by_visits the refills made since, which holds wherever a host
// preparation fell
function automatic void thr_bound_check(int s, longint from, int level, string what, bit by_visits = 1'b0);
  longint starts[$];
  bit [31:0] seen[$];
  foreach (sb.kept[i]) begin
    parsed_t p;
    bit repeated;
    if (sb.kept[i].status != FRAME_GOOD || sb.kept[i].start_edge <= from) continue;
    p = parse_frame(sb.kept[i].without_fcs());
    if (!p.ok || sb.session_of(p) != s || p.payload_len == 0) continue;
    repeated = 1'b0;
    foreach (seen[k]) if (seen[k] == p.h.seq) repeated = 1'b1;
    seen.push_back(p.h.seq);
    if (!repeated) starts.push_back(sb.kept[i].start_edge);
  end
  starts.sort();
  foreach (starts[i]) begin
    int allowed;
    if (by_visits) allowed = level + thr_visits(s, from, starts[i]);
    else allowed = level + sb.thr.supplied(s, starts[i]) - sb.thr.supplied(s, from);
    if (i + 1 > allowed) begin
      tb_error($sformatf("%s: %0d frames of session %0d started by edge %0d, %0d tokens were there to take", what, i + 1, s,
                         starts[i], allowed));
      return;
    end
  end
  $display("%s: %0d frames of session %0d after edge %0d, within the tokens available", what, starts.size(), s, from);
endfunction

// Refills made in (from, to], each of which adds at most one token
function automatic int thr_visits(int s, longint from, longint to);
  int n;
  n = 0;
  for (int i = 0; i < sb.thr.early.refill_edges[s].size(); i++)
    if (sb.thr.early.refill_edges[s][i] > from && sb.thr.early.refill_edges[s][i] <= to) n++;
  return n;
endfunction

// LAST TOKEN AND FIRST REFILL

task automatic test_thr_last_token();
  mst_strat_beat a0, a1, a2, a3, c, prior, on_edge, last;
  longint at, r, v;
  int tokens;
  thr_env(2, 1'b0);
  thr_setup(0, 2, 4);
  wait_edges(20);
  thr_read_tokens(0, tokens, "after the enable");

  // Two ARMs take both tokens and stay open. The ARM accepted on the edge that takes the last
  // token is checked on the next edge and refused. Session 1 has no throttle and sends beside it.
  at = edge_count + 4;
  a0 = arm(2'd0, 0, TMPL_NO_FIELDS, at);
  a1 = arm(2'd1, 0, TMPL_NO_FIELDS, at + 1);
  a2 = arm(2'd2, 0, TMPL_NO_FIELDS, at + 2);
  a3 = arm(2'd3, 1, TMPL_NO_FIELDS, at + 3, 1'b1);
  thr_aimed(a0, at, "first token");
  thr_aimed(a1, at + 1, "last token");
  thr_aimed(a2, at + 2, "ARM after the last token");
  thr_aimed(a3, at + 3, "unthrottled session");
  wait_tag_idle(2'd2);
  wait_tag_idle(2'd3);
  thr_read_tokens(0, tokens, "bucket empty");

  // The first order is committed just after a refill visit, which the full bucket loses. The
  // next visit refills: the ARM on the edge before it is refused and the ARM on its edge taken.
  r = sb.thr.next_refill(0, edge_count + 8);
  c = ctrl(2'd0, 0, 1'b1, 1'b0, r + 2);
  wait_beat(c);
  wait_tag_idle(2'd0);
  v = sb.thr.next_refill(0, r);
  $display("refill visits of session 0 on edges %0d and %0d", r, v);
  if (v < edge_count + 8) tb_error($sformatf("refill on edge %0d comes too soon after the commit", v));
  prior = arm(2'd2, 0, TMPL_NO_FIELDS, v - 1, 1'b1);
  on_edge = arm(2'd3, 0, TMPL_NO_FIELDS, v, 1'b1);
  thr_aimed(prior, v - 1, "ARM on the edge before the refill");
  thr_aimed(on_edge, v, "ARM on the refill edge");
  thr_read_tokens(0, tokens, "after the refill was taken");

  // the new order starts once the older one still held is committed and sent
  last = ctrl(2'd1, 0, 1'b1, 1'b0);
  for (int t = 1; t < 4; t++) wait_tag_idle(2'(t));

  thr_settle();
  thr_expect(a0, THR_PASS, "first token");
  thr_expect(a1, THR_PASS, "last token");
  thr_expect(a2, THR_THROTTLED, "ARM after the last token");
  thr_expect(prior, THR_THROTTLED, "ARM before the refill");
  thr_expect(on_edge, THR_PASS, "ARM on the refill edge");
  if (sb.outcome_count[MST_ST_REJ_THROTTLED] != 2)
    tb_error($sformatf("%0d REJ_THROTTLED statuses, 2 expected", sb.outcome_count[MST_ST_REJ_THROTTLED]));
  check_counters(2, "end of test");
endtask

// TOKEN RETURNS

task automatic test_thr_returns();
  mst_strat_beat a, x, y, b;
  longint start_edge, answer_edge;
  int tokens;
  string names[3] = '{"abort", "late miss", "range"};
  thr_env(1, 1'b0);

  // one token and no refill for the length of the test
  thr_setup(0, 1, 65535);
  foreach (names[k]) begin
    a = arm(2'd0, 0, TMPL_BIN);
    wait_numbered(a);
    x = arm(2'd1, 0, TMPL_BIN);
    wait_tag_idle(2'd1);
    thr_read_tokens(0, tokens, {names[k], ": token held"});
    case (k)
      0: b = ctrl(2'd0, 0, 1'b0, 1'b1);
      1: b = ctrl(2'd0, 0, 1'b1, 1'b0);
      default: b = field(2'd0, 0, 0, sb.tmpl[0][TMPL_BIN].field[0].limit + 1);
    endcase
    wait_tag_idle(2'd0);
    thr_read_tokens(0, tokens, {names[k], ": token returned"});
    y = arm(2'd1, 0, TMPL_NO_FIELDS, 0, 1'b1);
    wait_tag_idle(2'd1);
    thr_settle();
    thr_expect(a, THR_PASS, {names[k], ": order"});
    thr_expect(x, THR_THROTTLED, {names[k], ": ARM while the token is held"});
    thr_expect(y, THR_PASS, {names[k], ": ARM after the return"});

    // the sent order spent the token, a new enable fills the bucket again
    thr_write_ok(0, THR_REG_EN, 0);
    thr_write_ok(0, THR_REG_EN, 1);
  end
  if (sb.outcome_count[MST_ST_ABORTED] != 1 || sb.outcome_count[MST_ST_LATE_MISS] != 1 || sb.outcome_count[MST_ST_RANGE] != 1)
    tb_error($sformatf("%0d aborted, %0d late-miss and %0d range statuses, one each expected", sb.outcome_count[MST_ST_ABORTED],
                       sb.outcome_count[MST_ST_LATE_MISS], sb.outcome_count[MST_ST_RANGE]));

  // four open orders cut by one session reset return four tokens
  thr_write_ok(0, THR_REG_BURST, 4);
  thr_write_ok(0, THR_REG_EN, 0);
  thr_write_ok(0, THR_REG_EN, 1);
  for (int t = 0; t < 4; t++) begin
    a = arm(2'(t), 0, TMPL_BIN);
    wait_numbered(a);
  end
  wait_edges(8);
  thr_read_tokens(0, tokens, "four orders open");
  reset_by_abort(0, start_edge, answer_edge);
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));
  thr_settle();
  thr_read_tokens(0, tokens, "after the session reset");
  if (sb.outcome_count[MST_ST_SESS_RESET] != 4)
    tb_error($sformatf("%0d session-reset statuses, 4 expected", sb.outcome_count[MST_ST_SESS_RESET]));

  // a single order cut by a session reset, after a reopen
  session_open(0, 32'h6800_0000);
  thr_write_ok(0, THR_REG_BURST, 1);
  a = arm(2'd0, 0, TMPL_BIN);
  wait_numbered(a);
  wait_edges(8);
  thr_read_tokens(0, tokens, "one order open");
  reset_by_abort(0, start_edge, answer_edge);
  wait_tag_idle(2'd0);
  thr_settle();
  thr_read_tokens(0, tokens, "after the second session reset");
  session_open(0, 32'h6900_0000);
  y = arm(2'd1, 0, TMPL_NO_FIELDS, 0, 1'b1);
  wait_tag_idle(2'd1);
  thr_settle();
  thr_expect(y, THR_PASS, "order after the reopen");
  check_counters(1, "end of test");
endtask

// SPEND EDGE OF A SENT ORDER

// Burst 1 and a refill visit every 64 edges. An order armed k edges before a visit v takes the
// token and ends SENT near v. Its frame has started, so it ends on the edge after its decision d
// and spends the token on d + 2, and the hold counts in the level until then. The visit adds a
// token exactly when d + 2 < v, and a probe ARM on v, checked on the edge after it, takes that
// token. Over the sweep of k the spend falls on every edge around v.
task automatic test_thr_spend_edge();
  mst_strat_beat a, probe;
  longint r, v, decided, spend;
  int spend_on_visit, spend_before_visit, passed, throttled;
  thr_env(1, 1'b0);
  thr_setup(0, 1, 1);
  spend_on_visit = 0;
  spend_before_visit = 0;
  passed = 0;
  throttled = 0;
  for (int k = 8; k <= 26; k++) begin
    mst_order o;
    thr_result_t want, got;
    bit refused;
    r = sb.thr.next_refill(0, edge_count + 2);
    wait_until(r + 2);
    v = sb.thr.next_refill(0, r);
    a = arm(2'(k % 2), 0, TMPL_NO_FIELDS, v - k, 1'b1);
    probe = arm(2'(2 + k % 2), 0, TMPL_NO_FIELDS, v, 1'b1);
    thr_aimed(a, v - k, "order before the visit");
    o = sb.open_order[k % 2];
    thr_aimed(probe, v, "probe on the visit");
    wait_tag_idle(2'(k % 2));
    wait_tag_idle(2'(2 + k % 2));
    thr_settle();
    thr_expect(a, THR_PASS, $sformatf("k %0d: order before the visit", k));
    if (o == null || o.start_edge < 0) begin
      tb_error($sformatf("k %0d: the order before the visit never started", k));
      continue;
    end

    // the probe's outcome follows from the spend edge alone
    decided = o.start_edge + commit_deadline(sb.cfg[0], 20, o.lane4);
    spend = decided + 2;
    if (spend == v) spend_on_visit++;
    if (spend == v - 1) spend_before_visit++;
    want = (spend < v) ? THR_PASS : THR_THROTTLED;
    got = sb.thr.result(probe.arm_serial);
    refused = sb.thr.observed.exists(probe.arm_serial) && sb.thr.observed[probe.arm_serial] != 0;
    if (want == THR_PASS) passed++;
    else throttled++;
    $display("k %0d: order decided on edge %0d, token spent on %0d, visit on %0d, probe %s, model %s, engine %s", k, decided,
             spend, v, want.name(), got.name(), refused ? "REJ_THROTTLED" : "not throttled");
    if (got != want) tb_error($sformatf("k %0d: spend on edge %0d, visit on %0d: the model has the probe %s, %s expected", k,
                                        spend, v, got.name(), want.name()));
    if (!sb.thr.observed.exists(probe.arm_serial)) tb_error($sformatf("k %0d: no status seen for the probe", k));
    else if (refused != (want == THR_THROTTLED))
      tb_error($sformatf("k %0d: spend on edge %0d, visit on %0d: the engine has the probe %s, %s expected", k, spend, v,
                         refused ? "REJ_THROTTLED" : "not throttled", want.name()));
  end
  if (spend_on_visit == 0) tb_error("no token was spent on the edge of a visit");
  if (spend_before_visit == 0) tb_error("no token was spent on the edge before a visit");
  if (passed == 0 || throttled == 0) tb_error($sformatf("probes: %0d taken and %0d refused, both needed", passed, throttled));
endtask

// T1: ORDERS HELD OPEN ACROSS REFILLS

// ARMs with a commit on every free tag of the list stop_edge edge 'stop_edge'
task automatic thr_flood(int s, bit [3:0] tags, longint stop_edge, int gap = 0);
  mst_strat_beat b;
  while (edge_count < stop_edge) begin
    for (int t = 0; t < 4; t++)
      if (tags[t] && tag_free(2'(t)) && edge_count < stop_edge) begin
        b = arm(2'(t), s, TMPL_NO_FIELDS, 0, 1'b1);
        wait_numbered(b);
        if (gap > 0) wait_edges(gap);
      end
    @(negedge clk);
  end
endtask

task automatic test_thr_burst_held();
  mst_strat_beat held[3], b;
  longint from, hold_start, release_edge;
  int tokens, frames;
  thr_env(1, 1'b0);

  // burst 1 and a refill every 64 edges: one conservative order holds the token while the other
  // tags flood for twelve refills
  thr_setup(0, 1, 1);
  wait_edges(10);
  from = edge_count;
  held[0] = arm(2'd0, 0, TMPL_NO_FIELDS);
  wait_numbered(held[0]);
  hold_start = edge_count;
  thr_flood(0, 4'b1110, edge_count + 12 * 64);
  for (int t = 1; t < 4; t++) wait_tag_idle(2'(t));
  thr_read_tokens(0, tokens, "burst 1 held");
  frames = thr_frames(0, hold_start, edge_count);
  if (frames != 0) tb_error($sformatf("burst 1: %0d frames left while the only token was held", frames));
  release_edge = edge_count;
  b = ctrl(2'd0, 0, 1'b1, 1'b0);
  wait_tag_idle(2'd0);
  wait_edges(20);
  frames = thr_frames(0, release_edge, edge_count);
  if (frames != 1) tb_error($sformatf("burst 1: %0d frames after the commit, 1 expected", frames));
  thr_settle();
  thr_bound_check(0, from, 1, "burst 1");

  // burst 3: three orders hold the refilled bucket while the fourth tag floods
  thr_write_ok(0, THR_REG_BURST, 3);
  wait_edges(5 * 64);
  thr_read_tokens(0, tokens, "burst 3 refilled");
  from = edge_count;
  for (int t = 0; t < 3; t++) begin
    held[t] = arm(2'(t), 0, TMPL_NO_FIELDS);
    wait_numbered(held[t]);
  end
  hold_start = edge_count;
  thr_flood(0, 4'b1000, edge_count + 12 * 64);
  wait_tag_idle(2'd3);
  frames = thr_frames(0, hold_start, edge_count);
  release_edge = edge_count;
  for (int t = 0; t < 3; t++) b = ctrl(2'(t), 0, 1'b1, 1'b0);
  for (int t = 0; t < 3; t++) wait_tag_idle(2'(t));
  wait_edges(20);
  frames += thr_frames(0, release_edge, edge_count);
  if (frames != 3) tb_error($sformatf("burst 3: %0d frames from the held orders and the flood, 3 expected", frames));
  thr_settle();
  thr_bound_check(0, from, 3, "burst 3");
  for (int t = 0; t < 3; t++) thr_expect(held[t], THR_PASS, "held order");
  check_counters(1, "end of test");
endtask

// T2: HOST SEGMENT AND ARM ON THE LAST TOKEN

// Posts the host frame to the model: queued from the doorbell, prepared on some edge before its
// start word and not before the first edge on which a token was there for it
function automatic void thr_host_frame(int s, longint doorbell, longint start_edge, longint earliest_take = -1);
  if (earliest_take < 0) earliest_take = doorbell + 1;
  sb.thr.host_wait(s, 1'b1, doorbell);
  sb.thr.host_take(s, earliest_take, start_edge - 1);
  sb.thr.host_wait(s, 1'b0, earliest_take, start_edge - 1);
  sb.thr.host_spend(s, start_edge);
endfunction

// Start word of the next good host frame of session s, or -1
task automatic wait_host_start(int s, int from, output longint start_edge, input int timeout);
  start_edge = -1;
  repeat (timeout) begin
    for (int i = from; i < sb.kept.size(); i++) begin
      parsed_t p;
      p = parse_frame(sb.kept[i].without_fcs());
      if (sb.kept[i].status == FRAME_GOOD && p.ok && sb.session_of(p) == s && p.payload_len > 0 && p.payload_len != 20) begin
        start_edge = sb.kept[i].start_edge;
        return;
      end
    end
    @(negedge clk);
  end
endtask

// One race: with the bucket full after a refill visit, a host segment is queued and an ARM with
// its commit is aimed 'offset' edges after the doorbell's response. won is 1 when the order was
// sent, 0 when the segment took the token, -1 when the case could not be placed.
task automatic thr_race_once(int offset, int tag, output int won);
  mst_strat_beat b;
  longint doorbell, r, host_start, refill;
  int hosts, orders, before_hosts, before_orders, kept_from;
  won = -1;
  r = sb.thr.next_refill(0, edge_count + 2);
  wait_until(r + 2);
  refill = sb.thr.next_refill(0, r);
  before_hosts = sb.host_frames;
  before_orders = sb.order_frames;
  kept_from = sb.kept.size();
  thr_hold = edge_count;
  host_segment_submit(0, host_payload(100, 0));
  doorbell = thr_b_rise;
  if (doorbell + offset > edge_count + 1) begin
    b = arm(2'(tag), 0, TMPL_NO_FIELDS, doorbell + offset, 1'b1);
    thr_aimed(b, doorbell + offset, "ARM against the host segment");
  end
  wait_host_start(0, kept_from, host_start, 3000);
  if (host_start < 0) thr_hold = -1;
  if (host_start < 0) begin
    tb_error($sformatf("offset %0d: host segment never sent", offset));
    return;
  end
  thr_host_frame(0, doorbell, host_start);
  thr_hold = -1;
  wait_tag_idle(2'(tag));
  drain(50);
  if (b == null) return;

  // One token for the race: either the ARM took it and the segment waited for the refill, or the
  // segment took it and the ARM was refused.
  hosts = sb.host_frames - before_hosts;
  orders = sb.order_frames - before_orders;
  if (hosts != 1) tb_error($sformatf("offset %0d: %0d host frames, 1 expected", offset, hosts));
  if (orders == 1 && host_start < refill)
    tb_error($sformatf("offset %0d: order sent and host segment started on edge %0d, before the refill on %0d", offset,
                       host_start, refill));
  won = orders;
  $display("offset %0d: ARM on edge %0d, doorbell answered on %0d, host start word on %0d, refill on %0d, order %0s", offset,
           b.accepted_edge, doorbell, host_start, refill, (orders == 1) ? "sent" : "refused");
endtask

task automatic test_thr_host_race();
  longint from;
  int won[int];
  int order_won, host_won, last_order, first_host, result, runs;
  thr_env(1, 1'b0, 64, 1'b1);

  // The top does not show where a host preparation falls, so the ARMs of this session are not
  // judged one by one and each race is judged by its own rule below.
  sb.thr.unjudged[0] = 1'b1;

  // burst 1 and a refill every 1,024 edges, host segments take tokens
  thr_setup(0, 1, 16, 1'b1);
  from = edge_count;
  runs = 0;

  // coarse sweep, then every offset between the last that the order won and the first that the
  // host segment won, where the preparation and the ARM's check meet
  for (int offset = 4; offset <= 124; offset += 8) begin
    thr_race_once(offset, runs++ % 4, result);
    if (result >= 0) won[offset] = result;
  end
  last_order = -1;
  first_host = -1;
  foreach (won[offset]) begin
    if (won[offset] == 1 && first_host < 0) last_order = offset;
    if (won[offset] == 0 && first_host < 0) first_host = offset;
  end
  if (last_order >= 0 && first_host > last_order)
    for (int offset = last_order + 1; offset < first_host; offset++) begin
      thr_race_once(offset, runs++ % 4, result);
      if (result >= 0) won[offset] = result;
    end
  order_won = 0;
  host_won = 0;
  foreach (won[offset])
    if (won[offset] == 1) order_won++;
    else host_won++;
  thr_settle();
  thr_bound_check(0, from, 1, "host race", 1'b1);
  $display("host race: %0d offsets, the ARM won %0d and the host segment %0d, crossing between offsets %0d and %0d", won.size(),
           order_won, host_won, last_order, first_host);
  if (order_won == 0 || host_won == 0) tb_error("the race was not won both ways over the offsets");
  wait_tx_consumed();
  host_final_check();
endtask

// SPEND EDGE OF A HOST FRAME

// THR_HOST, burst 1 and a refill visit every 64 edges. With the bucket full a host segment is
// queued, takes the token and spends it on the edge on which its start word leaves, s. The hold
// counts in the level until then, so the visit v adds a token exactly when s < v, and a probe ARM
// on v, checked on v + 1, takes that token. The doorbell is aimed so that s falls on every edge
// from 24 edges before v to two edges after it. Where s > v + 1 the preparation may come after the probe's check, so such a probe is
// left to the model, which reports it undetermined unless the window decides it.
task automatic test_thr_host_spend_edge();
  localparam int SLIP_LOW = -24;
  localparam int SLIP_HIGH = 1;
  mst_strat_beat probe;
  longint r, v, doorbell, host_start, called;
  int lead, latency, kept_from, trials, hits[int], passed, throttled, tokens;
  thr_env(1, 1'b0, 64, 1'b1);
  sb.thr.undetermined_ok = 1'b1;
  thr_setup(0, 1, 1, 1'b1);
  lead = 12;
  latency = 40;
  passed = 0;
  throttled = 0;
  for (trials = 0; trials < 2 * (SLIP_HIGH - SLIP_LOW + 2); trials++) begin
    int slip, aim;
    thr_result_t want, got;
    bit refused;
    aim = SLIP_LOW + trials % (SLIP_HIGH - SLIP_LOW + 2);
    drain(50);
    r = sb.thr.next_refill(0, edge_count + 2);
    v = sb.thr.next_refill(0, r);
    if (v - aim - latency - lead <= r + 2) v = sb.thr.next_refill(0, v);
    probe = arm(2'(trials % 4), 0, TMPL_NO_FIELDS, v, 1'b1);
    wait_until(v + aim - latency - lead);
    kept_from = sb.kept.size();
    thr_hold = edge_count;
    called = edge_count;
    host_segment_submit(0, host_payload(100, 0));
    doorbell = thr_b_rise;
    wait_host_start(0, kept_from, host_start, 3000);
    thr_aimed(probe, v, "probe on the visit");

    // the free count after the probe's check tells a lost refill from a token that the check missed
    thr_read_tokens(0, tokens, $sformatf("trial %0d after the probe", trials));
    if (host_start < 0) begin
      thr_hold = -1;
      tb_error($sformatf("trial %0d: host segment never sent", trials));
      continue;
    end
    thr_host_frame(0, doorbell, host_start);
    thr_hold = -1;
    lead = int'(doorbell - called);
    latency = int'(host_start - doorbell);
    wait_tag_idle(2'(trials % 4));
    thr_settle();

    slip = int'(host_start - v);
    got = sb.thr.result(probe.arm_serial);
    refused = sb.thr.observed.exists(probe.arm_serial) && sb.thr.observed[probe.arm_serial] != 0;
    $display("trial %0d: doorbell on edge %0d, host start word on %0d, visit on %0d, probe model %s, engine %s", trials, doorbell,
             host_start, v, got.name(), refused ? "REJ_THROTTLED" : "not throttled");
    if (slip < SLIP_LOW || slip > SLIP_HIGH) continue;
    if (!hits.exists(slip)) hits[slip] = 0;
    hits[slip]++;
    want = (slip < 0) ? THR_PASS : THR_THROTTLED;
    if (want == THR_PASS) passed++;
    else throttled++;
    if (got != want)
      tb_error($sformatf("trial %0d: spend on edge %0d, visit on %0d: the model has the probe %s, %s expected", trials,
                         host_start, v, got.name(), want.name()));
    if (!sb.thr.observed.exists(probe.arm_serial)) tb_error($sformatf("trial %0d: no status seen for the probe", trials));
    else if (refused != (want == THR_THROTTLED))
      tb_error($sformatf("trial %0d: spend on edge %0d, visit on %0d: the engine has the probe %s, %s expected", trials,
                         host_start, v, refused ? "REJ_THROTTLED" : "not throttled", want.name()));
  end
  foreach (hits[slip]) $display("measured: %0d host frames spent their token %0d edges after the visit", hits[slip], slip);
  for (int slip = -1; slip <= 1; slip++)
    if (!hits.exists(slip)) tb_error($sformatf("no host frame spent its token %0d edges after a visit", slip));
  if (passed == 0 || throttled == 0) tb_error($sformatf("probes: %0d taken and %0d refused, both needed", passed, throttled));
  wait_tx_consumed();
  host_final_check();
endtask

// T3: HOST QUEUE AND ARM FLOOD SHARE THE REFILLS

task automatic test_thr_host_share();
  longint from, stop_edge, t_end;
  int hosts, orders, refills, queued;
  thr_env(1, 1'b0, 64, 1'b1);
  sb.thr.unjudged[0] = 1'b1;
  thr_setup(0, 2, 1, 1'b1);
  wait_edges(200);

  // a queue of host segments, then ARMs on every free tag while the queue lasts
  from = edge_count;
  queued = 12;
  for (int k = 0; k < queued; k++) host_segment_submit(0, host_payload(100, 0), 8'h08, 1'b0, 0, k == queued - 1);
  stop_edge = edge_count + 40 * 64;
  fork
    thr_flood(0, 4'b1111, stop_edge);
  join_none
  while (edge_count < stop_edge && sb.host_queue[0].size() > 0) @(negedge clk);
  t_end = edge_count;
  wait_until(stop_edge);
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));
  drain(100);

  hosts = thr_frames(0, from, t_end, 1'b1);
  orders = thr_frames(0, from, t_end) - hosts;
  thr_settle();
  refills = sb.thr.early.refill_edges[0].size();
  for (int i = 0; i < sb.thr.early.refill_edges[0].size(); i++)
    if (sb.thr.early.refill_edges[0][i] <= from || sb.thr.early.refill_edges[0][i] > t_end) refills--;
  $display("host share: %0d refill visits from edge %0d to %0d, %0d host frames and %0d orders", refills, from, t_end, hosts, orders);

  // While a segment waits every second refill is kept for it, so the queue gets at least half of
  // them, and the ARMs get the others unless a host preparation comes first
  if (hosts < refills / 2 - 1) tb_error($sformatf("%0d host frames for %0d refills, at least %0d expected", hosts, refills, refills / 2 - 1));
  if (orders < 1) tb_error("no order sent while the host queue waited");
  thr_bound_check(0, from, 2, "host share", 1'b1);
  wait_tx_consumed();
  host_final_check();
endtask

// T4: FROM RESET, AND AFTER A PERIOD WRITE

// The first order holds the bucket's only token and is committed after the refill visit that the
// full bucket loses. ARMs then go on the edge before the next refill and on its edge.
task automatic thr_refill_edge_case(int s, string what);
  mst_strat_beat a, c, prior, on_edge;
  longint r, v;
  int tokens;
  a = arm(2'd0, s, TMPL_NO_FIELDS);
  wait_numbered(a);
  r = sb.thr.next_refill(s, edge_count + 8);
  c = ctrl(2'd0, s, 1'b1, 1'b0, r + 2);
  wait_tag_idle(2'd0);
  v = sb.thr.next_refill(s, r);
  if (v < edge_count + 8) tb_error($sformatf("%s: refill on edge %0d comes too soon", what, v));
  prior = arm(2'd2, s, TMPL_NO_FIELDS, v - 1, 1'b1);
  on_edge = arm(2'd3, s, TMPL_NO_FIELDS, v, 1'b1);
  thr_aimed(prior, v - 1, {what, ": ARM before the refill"});
  thr_aimed(on_edge, v, {what, ": ARM on the refill edge"});
  wait_tag_idle(2'd2);
  wait_tag_idle(2'd3);
  thr_settle();
  thr_read_tokens(s, tokens, what);
  thr_expect(a, THR_PASS, {what, ": holding order"});
  thr_expect(prior, THR_THROTTLED, {what, ": ARM before the refill"});
  thr_expect(on_edge, THR_PASS, {what, ": ARM on the refill edge"});
  $display("%s: refill visits on edges %0d and %0d, cycle counts %0d and %0d", what, r, v, r - sb.thr.early.origin,
           v - sb.thr.early.origin);
endtask

task automatic thr_check_reset_values(int s, string what);
  bit [31:0] v;
  bit [31:0] want[5] = '{0, THR_BURST_RESET, THR_PERIOD_RESET, 0, 0};
  bit [19:0] offsets[5] = '{REG_S_THR_EN, REG_S_THR_BURST, REG_S_THR_PERIOD, REG_S_THR_HOST, REG_S_THR_TOKENS};
  string names[5] = '{"THR_EN", "THR_BURST", "THR_PERIOD", "THR_HOST", "THR_TOKENS"};
  foreach (offsets[i]) begin
    axil.read_ok(session_reg(s, offsets[i]), v);
    if (v != want[i]) tb_error($sformatf("%s: session %0d %s reads %0d, reset value %0d", what, s, names[i], v, want[i]));
  end
  axil.read_ok(REG_THR_TICK_CYCLES, v);
  if (v != THR_TICK_RESET) tb_error($sformatf("%s: THR_TICK_CYCLES reads %0d, reset value %0d", what, v, THR_TICK_RESET));
endtask

task automatic test_thr_from_reset();
  mst_strat_beat b;
  longint r;
  thr_check_reset_values(0, "after power-on");

  // the tick keeps its reset value, so refills fall on cycle counts that are multiples of 391
  thr_env(1, 1'b0, THR_TICK_RESET);
  thr_setup(0, 1, 1);
  thr_refill_edge_case(0, "period 1 from reset");

  // a period write reloads the countdown on its edge: the next refill comes three visits after it
  r = sb.thr.next_refill(0, edge_count + 2);
  wait_until(r + 100);
  thr_write_ok(0, THR_REG_PERIOD, 3);
  thr_refill_edge_case(0, "period 3 after its write");

  // rst in mid-traffic clears the throttle, and the refills follow the tick from its end
  b = arm(2'd1, 0, TMPL_NO_FIELDS, 0, 1'b1);
  wait_edges(3);
  reset_core_alone();
  wait_edges(20);
  thr_check_reset_values(0, "after rst");
  setup_sessions(1, 1'b0, 32'h6a00_0000, 1'b0);
  template_must_load(0, TMPL_NO_FIELDS, order_template(20));
  thr_setup(0, 1, 2);
  thr_refill_edge_case(0, "period 2 after rst");
endtask

// T5: WRITES IN MID-TRAFFIC

// Edges from a THR_* write's call to the edge that raises its bvalid, for aiming beats at it
task automatic thr_write_latency(int s, output longint latency);
  longint called;
  @(negedge clk);
  called = edge_count;
  thr_write_ok(s, THR_REG_HOST, 0);
  latency = thr_b_rise - called;
endtask

task automatic test_thr_mid_traffic();
  mst_strat_beat held[4], b, take, after;
  int tokens;
  longint stop_edge, latency, called, write_edge;
  thr_env(2, 1'b0);

  // Lowered burst: eight tokens, two held by open orders, the burst written to 3. An ARM checked
  // on the write's edge takes a token there, and the clamp on the same edge leaves none for the
  // ARM checked on the next edge. Later orders of the session wait behind the held ones.
  thr_setup(0, 8, 1000);
  wait_edges(10);
  for (int t = 0; t < 2; t++) begin
    held[t] = arm(2'(t), 0, TMPL_BIN);
    wait_numbered(held[t]);
  end
  thr_write_latency(0, latency);
  @(negedge clk);
  called = edge_count;
  write_edge = called + latency - 1;
  take = arm(2'd2, 0, TMPL_NO_FIELDS, write_edge - 1, 1'b1);
  after = arm(2'd3, 0, TMPL_NO_FIELDS, write_edge, 1'b1);
  thr_write_ok(0, THR_REG_BURST, 3);
  thr_read_tokens(0, tokens, "after the lowered burst");
  if (thr_b_rise - 1 != write_edge)
    tb_error($sformatf("burst write took effect on edge %0d, aimed at %0d", thr_b_rise - 1, write_edge));
  thr_aimed(take, write_edge - 1, "ARM checked on the burst write's edge");
  thr_aimed(after, write_edge, "ARM checked after the burst write");
  wait_tag_idle(2'd3);
  for (int t = 0; t < 2; t++) b = ctrl(2'(t), 0, 1'b0, 1'b1);
  for (int t = 0; t < 3; t++) wait_tag_idle(2'(t));
  thr_read_tokens(0, tokens, "holds returned under the lowered burst");
  thr_settle();
  thr_expect(take, THR_PASS, "ARM checked on the burst write's edge");
  thr_expect(after, THR_THROTTLED, "ARM checked after the burst write");

  // Enable with four orders open that took no token: the load is the burst, and their ends
  // return nothing
  thr_write_ok(0, THR_REG_EN, 0);
  thr_write_ok(0, THR_REG_BURST, 2);
  for (int t = 0; t < 4; t++) begin
    held[t] = arm(2'(t), 0, TMPL_BIN);
    wait_numbered(held[t]);
  end
  thr_write_ok(0, THR_REG_EN, 1);
  thr_read_tokens(0, tokens, "enabled with four unmarked orders");
  for (int t = 0; t < 2; t++) begin
    mst_strat_beat last;
    foreach (sb.tmpl[0][TMPL_BIN].field[i]) last = field(2'(t), 0, i, random_value(sb.tmpl[0][TMPL_BIN], i), 0, i == 3);
  end
  for (int t = 2; t < 4; t++) b = ctrl(2'(t), 0, 1'b0, 1'b1);
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));
  thr_read_tokens(0, tokens, "unmarked orders ended");
  thr_flood(0, 4'b1111, edge_count + 300, 20);
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));
  thr_settle();
  if (sb.thr.early.throttled[0] < 2) tb_error("too few ARMs throttled after the enable with unmarked orders");

  // Period written during a flood: the refills follow the new period from the write's edge
  stop_edge = edge_count + 1200;
  fork
    thr_flood(0, 4'b1111, stop_edge, 10);
    begin
      wait_edges(300);
      thr_write_ok(0, THR_REG_PERIOD, 1);
      wait_edges(400);
      thr_write_ok(0, THR_REG_PERIOD, 5);
    end
  join
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));

  // Enable cleared with two marked holds: an ARM passes unchecked, a hold still returns on its
  // end, and the next enable loads the burst less the hold still marked
  thr_write_ok(0, THR_REG_BURST, 3);
  thr_write_ok(0, THR_REG_EN, 0);
  thr_write_ok(0, THR_REG_EN, 1);
  for (int t = 0; t < 2; t++) begin
    held[t] = arm(2'(t), 0, TMPL_BIN);
    wait_numbered(held[t]);
  end
  thr_write_ok(0, THR_REG_EN, 0);
  b = arm(2'd2, 0, TMPL_NO_FIELDS, 0, 1'b1);
  wait_numbered(b);
  b = ctrl(2'd0, 0, 1'b0, 1'b1);
  wait_tag_idle(2'd0);
  thr_read_tokens(0, tokens, "disabled, one hold returned");
  thr_write_ok(0, THR_REG_EN, 1);
  thr_read_tokens(0, tokens, "enabled again with one hold open");
  b = ctrl(2'd1, 0, 1'b0, 1'b1);
  for (int t = 1; t < 3; t++) wait_tag_idle(2'(t));
  thr_read_tokens(0, tokens, "last hold returned");
  thr_flood(0, 4'b1111, edge_count + 200, 10);
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));
  thr_settle();
  thr_read_tokens(0, tokens, "end of test");
  check_counters(2, "end of test");
endtask

// T6: HOST SEGMENT WAITING FOR A TOKEN PAST THE PERSIST BASE

task automatic test_thr_host_persist();
  mst_strat_beat a, c;
  longint doorbell, host_start, refill, quiet_until;
  int probes_before, kept_from;
  thr_env(1, 1'b0, 64, 1'b1);

  // The open order holds the only token, so the host segment waits for it. The first refill comes
  // 64 x 1,500 edges after the enable, later than two persist intervals of RTO_INIT (100 ticks of
  // 391 edges).
  thr_setup(0, 1, 1500, 1'b1);
  a = arm(2'd0, 0, TMPL_NO_FIELDS);
  wait_numbered(a);
  probes_before = peer.conn[0].probes;
  kept_from = sb.kept.size();
  thr_hold = edge_count;
  host_segment_submit(0, host_payload(200, 0));
  doorbell = thr_b_rise;
  quiet_until = doorbell + 2 * 100 * 391 + 1000;
  refill = sb.thr.next_refill(0, doorbell);
  if (refill < quiet_until) tb_error($sformatf("refill on edge %0d falls inside the quiet time to %0d", refill, quiet_until));
  wait_until(quiet_until);
  if (peer.conn[0].probes != probes_before)
    tb_error($sformatf("%0d window probes while the host segment waited for a token", peer.conn[0].probes - probes_before));
  if (sb.host_queue[0].size() != 1) tb_error("host segment left without a token");

  // the commit spends the order's token, and the segment leaves after the next refill
  c = ctrl(2'd0, 0, 1'b1, 1'b0);
  wait_tag_idle(2'd0);
  refill = sb.thr.next_refill(0, edge_count);
  wait_host_start(0, kept_from, host_start, int'(refill - edge_count) + 2000);
  thr_hold = -1;
  if (host_start < 0) tb_error("host segment never sent after the refill");
  else begin
    thr_host_frame(0, doorbell, host_start, refill + 1);
    if (host_start <= refill) tb_error($sformatf("host segment started on edge %0d, before the refill on %0d", host_start, refill));
    $display("host segment waited from edge %0d, refill on %0d, start word on %0d", doorbell, refill, host_start);
  end
  if (peer.conn[0].probes != probes_before) tb_error("window probe sent while the host segment waited");
  wait_tx_consumed();
  thr_settle();
  host_final_check();
endtask

// T7: INSTRUMENTATION COUNTERS

task automatic test_thr_counters();
  longint stop_edge, value;
  int tokens;
  thr_env(2, 1'b0);
  thr_setup(0, 2, 2);
  thr_setup(1, 1, 4);
  stop_edge = edge_count + 3000;
  fork
    thr_flood(0, 4'b0011, stop_edge);
    thr_flood(1, 4'b1100, stop_edge);
    while (edge_count < stop_edge) begin
      thr_read_counter(0, value, "session 0 during the flood");
      thr_read_counter(1, value, "session 1 during the flood");
      thr_read_tokens(0, tokens, "session 0 during the flood");
      wait_edges(50);
    end
  join
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));
  thr_settle();
  check_counters(2, "after the flood");
  if (sb.instr.counters[0][CNT_THROTTLED] == 0 || sb.instr.counters[1][CNT_THROTTLED] == 0)
    tb_error("the flood throttled no ARM on one of the sessions");

  // clear, then count again from zero
  axil.write_ok(INS_COUNTER_CLEAR, 32'd1);
  sb.instr.clear_counters();
  check_counters(2, "after the clear");
  thr_flood(0, 4'b1111, edge_count + 600);
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));
  thr_settle();
  check_counters(2, "after the clear and a second flood");
endtask

// RETURN EDGE OF EACH END

// How the order that holds the token ends. Session 0 is speculative and its start word leaves on
// t = a + 3 for an ARM on edge a. Session 1 is conservative and its orders never start.
typedef enum int {
  THR_CASE_COMMIT_MISS,       // no commit, the commit deadline passes on the wire
  THR_CASE_FIELD_MISS,        // no field, a field deadline passes on the wire
  THR_CASE_COMMIT_SHORT,      // a commit without the fields on t + 2
  THR_CASE_RANGE_STARTED,     // an out-of-range field on t + 1
  THR_CASE_ABORT_STARTED,     // a strategy abort on t + 3
  THR_CASE_ABORT_BEFORE_WORD, // a strategy abort on t - 1
  THR_CASE_ABORT_ON_WORD,     // a strategy abort on t
  THR_CASE_RANGE_UNSTARTED,   // an out-of-range field on a + 2
  THR_CASE_ABORT_UNSTARTED,   // a strategy abort on a + 2
  THR_CASE_SHORT_UNSTARTED    // a commit without the fields on a + 2
} thr_end_case_t;

localparam int THR_START_OFFSET = 3;

function automatic bit thr_case_speculative(thr_end_case_t kind);
  return kind < THR_CASE_RANGE_UNSTARTED;
endfunction

function automatic int thr_case_template(thr_end_case_t kind);
  return (kind == THR_CASE_COMMIT_MISS || kind == THR_CASE_ABORT_STARTED || kind == THR_CASE_ABORT_BEFORE_WORD ||
          kind == THR_CASE_ABORT_ON_WORD) ? TMPL_NO_FIELDS : TMPL_BIN;
endfunction

// Edge of the beat that ends the order, relative to its ARM, or -1 for a deadline miss
function automatic int thr_case_beat(thr_end_case_t kind);
  case (kind)
    THR_CASE_COMMIT_SHORT: return THR_START_OFFSET + 2;
    THR_CASE_RANGE_STARTED: return THR_START_OFFSET + 1;
    THR_CASE_ABORT_STARTED: return THR_START_OFFSET + 3;
    THR_CASE_ABORT_BEFORE_WORD: return THR_START_OFFSET - 1;
    THR_CASE_ABORT_ON_WORD: return THR_START_OFFSET;
    THR_CASE_RANGE_UNSTARTED, THR_CASE_ABORT_UNSTARTED, THR_CASE_SHORT_UNSTARTED: return 2;
    default: return -1;
  endcase
endfunction

// Decision edge of an order armed on edge a whose start word left on t in the lane given
function automatic longint thr_case_decision(thr_end_case_t kind, longint a, longint t, bit lane4);
  mst_template m;
  longint d;
  m = sb.tmpl[0][TMPL_BIN];
  case (kind)
    THR_CASE_COMMIT_MISS: return t + commit_deadline(sb.cfg[0], 20, lane4) + 1;
    THR_CASE_FIELD_MISS: begin
      d = -1;
      foreach (m.field[i])
        if (m.field[i].valid && (d < 0 || t + field_deadline(sb.cfg[0], m, i, lane4) + 1 < d))
          d = t + field_deadline(sb.cfg[0], m, i, lane4) + 1;
      return d;
    end
    THR_CASE_RANGE_STARTED, THR_CASE_RANGE_UNSTARTED: return a + thr_case_beat(kind) + 1;
    default: return a + thr_case_beat(kind);
  endcase
endfunction

// Edges from the decision to the end: a frame on the wire ends one edge after its decision unless
// a deadline miss or a range failure ended it
function automatic int thr_case_delay(thr_end_case_t kind, bit started);
  return (started && kind != THR_CASE_COMMIT_MISS && kind != THR_CASE_FIELD_MISS &&
          kind != THR_CASE_RANGE_STARTED) ? 1 : 0;
endfunction

function automatic bit [3:0] thr_case_code(thr_end_case_t kind);
  case (kind)
    THR_CASE_COMMIT_MISS, THR_CASE_FIELD_MISS, THR_CASE_COMMIT_SHORT, THR_CASE_SHORT_UNSTARTED: return MST_ST_LATE_MISS;
    THR_CASE_RANGE_STARTED, THR_CASE_RANGE_UNSTARTED: return MST_ST_RANGE;
    default: return MST_ST_ABORTED;
  endcase
endfunction

// One case: the order takes the bucket's only token and ends, and a probe ARM with its commit is
// accepted 'probe_offset' edges after the order's ARM. The token comes back on the edge after the
// end, and the probe sees it exactly when it was accepted on that edge or later. at_boundary counts
// the probes on the edge before the return and on its edge, and cannot_probe the cases whose edge
// before the return carried the order's own beat.
task automatic thr_end_once(thr_end_case_t kind, int probe_offset, ref int at_boundary[2], ref int cannot_probe);
  mst_strat_beat order, probe, b;
  mst_order o;
  longint a, decided, moved, status_edge;
  bit [3:0] code;
  bit started, refused, want_throttled;
  int s, tmpl, beat_offset;
  s = thr_case_speculative(kind) ? 0 : 1;
  tmpl = thr_case_template(kind);
  beat_offset = thr_case_beat(kind);
  drain(50);
  thr_write_ok(s, THR_REG_EN, 0);
  thr_write_ok(s, THR_REG_EN, 1);
  @(negedge clk);
  a = edge_count + 4;
  order = arm(2'd0, s, tmpl, a);
  case (kind)
    THR_CASE_COMMIT_SHORT, THR_CASE_SHORT_UNSTARTED: b = ctrl(2'd0, s, 1'b1, 1'b0, a + beat_offset);
    THR_CASE_RANGE_STARTED, THR_CASE_RANGE_UNSTARTED:
      b = field(2'd0, s, 0, sb.tmpl[s][TMPL_BIN].field[0].limit + 1, a + beat_offset);
    THR_CASE_ABORT_STARTED, THR_CASE_ABORT_BEFORE_WORD, THR_CASE_ABORT_ON_WORD, THR_CASE_ABORT_UNSTARTED:
      b = ctrl(2'd0, s, 1'b0, 1'b1, a + beat_offset);
    default: b = null;
  endcase
  probe = arm(2'd1, s, TMPL_NO_FIELDS, a + probe_offset, 1'b1);
  thr_aimed(order, a, {kind.name(), ": order holding the token"});
  o = sb.open_order[0];
  if (b != null) begin
    wait_beat(b);
    if (b.accepted_edge != a + beat_offset)
      tb_error($sformatf("%s: the beat that ends the order was accepted on edge %0d, aimed at %0d", kind.name(), b.accepted_edge,
                         a + beat_offset));
  end
  thr_aimed(probe, a + probe_offset, {kind.name(), ": probe"});
  wait_tag_idle(2'd0);
  wait_tag_idle(2'd1);
  thr_settle();
  if (o == null) begin
    tb_error($sformatf("%s: the order holding the token never opened", kind.name()));
    return;
  end

  // The case must be the one intended. An abort near the start word may or may not let the word
  // leave, and the rule is applied to what the wire showed.
  code = order_outcome(sb.cfg[s], sb.tmpl[s][tmpl], o, decided);
  started = o.start_edge >= 0;
  if (code != thr_case_code(kind))
    tb_error($sformatf("%s: the order ended with code %0d, not the case intended", kind.name(), code));
  if (kind != THR_CASE_ABORT_BEFORE_WORD && kind != THR_CASE_ABORT_ON_WORD && started != thr_case_speculative(kind))
    tb_error($sformatf("%s: %s, not the case intended", kind.name(), started ? "its frame started" : "no frame"));
  if (started && o.start_edge != a + THR_START_OFFSET)
    tb_error($sformatf("%s: start word on edge %0d, ARM on %0d, so the beats were not placed as intended", kind.name(),
                       o.start_edge, a));
  if (decided != thr_case_decision(kind, a, a + THR_START_OFFSET, o.lane4))
    tb_error($sformatf("%s: decided on edge %0d, the case places it on %0d", kind.name(), decided,
                       thr_case_decision(kind, a, a + THR_START_OFFSET, o.lane4)));

  moved = decided + thr_case_delay(kind, started) + 1;
  want_throttled = moved > probe.accepted_edge;
  if (probe.accepted_edge == moved - 1) at_boundary[0]++;
  if (probe.accepted_edge == moved) at_boundary[1]++;
  if (b != null && b.accepted_edge == moved - 1) cannot_probe++;
  refused = sb.thr.observed.exists(probe.arm_serial) && sb.thr.observed[probe.arm_serial] != 0;
  status_edge = -1;
  foreach (sb.judged[i]) if (sb.judged[i].order == o) status_edge = sb.judged[i].status.at_edge;
  $display("%s: decided on edge %0d, start word on %0d, status beat on %0d, token back on %0d, probe on %0d %s, model %s, engine %s",
           kind.name(), decided, o.start_edge, status_edge, moved, probe.accepted_edge, want_throttled ? "refused" : "taken",
           sb.thr.result(probe.arm_serial).name(), refused ? "REJ_THROTTLED" : "not throttled");
  thr_expect(order, THR_PASS, {kind.name(), ": order holding the token"});
  thr_expect(probe, want_throttled ? THR_THROTTLED : THR_PASS, {kind.name(), ": probe"});
  if (!sb.thr.observed.exists(probe.arm_serial)) tb_error($sformatf("%s: no status seen for the probe", kind.name()));
  else if (refused != want_throttled)
    tb_error($sformatf("%s: token back on edge %0d, probe accepted on %0d: the engine has it %s", kind.name(), moved,
                       probe.accepted_edge, refused ? "REJ_THROTTLED" : "not throttled"));
endtask

// Burst 1 and no refill. For each kind of end the probe is swept over the edges from the one
// before the earliest return to the latest return, over both start lanes and, for an abort near the
// start word, over both outcomes of the start. The strategy port takes one beat an edge, so no
// probe goes on the edge of the order's own beat.
task automatic test_thr_return_edge();
  thr_end_case_t kinds[$];
  throttle_on();
  sb.keep_frames = 1'b1;
  sb.keep_judged = 1'b1;
  setup_sessions(2, 1'b1, 32'h6000_0000, 1'b0, 64'b10);
  for (int s = 0; s < 2; s++) template_must_load(s, TMPL_NO_FIELDS, order_template(20));
  thr_tick_write(64);
  for (int s = 0; s < 2; s++) thr_setup(s, 1, 65535);
  for (int k = THR_CASE_COMMIT_MISS; k <= THR_CASE_SHORT_UNSTARTED; k++) kinds.push_back(thr_end_case_t'(k));
  foreach (kinds[k]) begin
    int at_boundary[2];
    int cannot_probe, cases;
    longint first, last;
    bit may_start, may_stay;
    may_start = thr_case_speculative(kinds[k]);
    may_stay = !may_start || kinds[k] == THR_CASE_ABORT_BEFORE_WORD || kinds[k] == THR_CASE_ABORT_ON_WORD;
    first = -1;
    last = -1;
    for (int lane = 0; lane < 2; lane++) begin
      longint d;
      d = thr_case_decision(kinds[k], 0, THR_START_OFFSET, lane[0]);
      if (first < 0 || d + 1 + thr_case_delay(kinds[k], may_start && !may_stay) < first)
        first = d + 1 + thr_case_delay(kinds[k], may_start && !may_stay);
      if (d + 1 + thr_case_delay(kinds[k], may_start) > last) last = d + 1 + thr_case_delay(kinds[k], may_start);
    end
    at_boundary = '{0, 0};
    cannot_probe = 0;
    cases = 0;
    for (longint offset = first - 1; offset <= last; offset++)
      if (offset != thr_case_beat(kinds[k])) begin
        thr_end_once(kinds[k], int'(offset), at_boundary, cannot_probe);
        cases++;
      end
    $display("%s: %0d probes, %0d on the edge before the return, %0d on its edge, %0d cases with the order's beat on the edge before",
             kinds[k].name(), cases, at_boundary[0], at_boundary[1], cannot_probe);
    if (at_boundary[1] == 0) tb_error($sformatf("%s: no probe on the edge of the return", kinds[k].name()));
    if (at_boundary[0] == 0 && cannot_probe == 0)
      tb_error($sformatf("%s: no probe on the edge before the return", kinds[k].name()));
  end
  check_counters(2, "end of test");
endtask

// T8: TICK LOWERED BELOW THE COUNT

// Edges from a THR_TICK_CYCLES write's call to the edge that raises its bvalid. The write leaves
// the register as it is.
task automatic thr_tick_write_latency(output longint latency);
  longint called;
  @(negedge clk);
  called = edge_count;
  axil.write_ok(REG_THR_TICK_CYCLES, thr_tick_shadow);
  latency = thr_b_rise - called;
endtask

// Three ARMs with their commits, accepted on v - 2, v - 1 and v for a visit of session 0 on edge v.
// Only the last sees the visit's token.
task automatic thr_tick_probes(longint v, bit [1:0] tags[3], string what, output mst_strat_beat probes[3]);
  for (int i = 0; i < 3; i++) probes[i] = arm(tags[i], 0, TMPL_NO_FIELDS, v - 2 + i, 1'b1);
endtask

function automatic void thr_tick_judge(mst_strat_beat probes[3], longint v, string what);
  for (int i = 0; i < 3; i++) begin
    thr_result_t want;
    bit refused;
    want = (i == 2) ? THR_PASS : THR_THROTTLED;
    if (probes[i].accepted_edge != v - 2 + i)
      tb_error($sformatf("%s: ARM %0d accepted on edge %0d, aimed at %0d", what, i, probes[i].accepted_edge, v - 2 + i));
    thr_expect(probes[i], want, $sformatf("%s: ARM %0d", what, i));
    refused = sb.thr.observed.exists(probes[i].arm_serial) && sb.thr.observed[probes[i].arm_serial] != 0;
    if (!sb.thr.observed.exists(probes[i].arm_serial)) tb_error($sformatf("%s: no status seen for ARM %0d", what, i));
    else if (refused != (want == THR_THROTTLED))
      tb_error($sformatf("%s: ARM %0d accepted on edge %0d is %s in the engine, %s expected", what, i, probes[i].accepted_edge,
                         refused ? "REJ_THROTTLED" : "not throttled", want.name()));
  end
endfunction

// Burst 1 and period 1 at the reset tick of 391. The token is spent early in a tick, and
// THR_TICK_CYCLES is written to 64 when the count is past 150. The count's next value passes 64 on
// the edge after the write's, so the tick fires there and session 0 is visited on the edge after
// that. The count restarts at 0 with the tick, so the next visit follows 64 edges later.
task automatic test_thr_tick_lowered();
  mst_strat_beat b, first[3], second[3];
  longint latency, called, write_edge, visit;
  thr_env(1, 1'b0, THR_TICK_RESET);
  thr_setup(0, 1, 1);

  // the only token spent just after a visit of the reset tick
  while ((edge_count - thr_rst_edge) % THR_TICK_RESET < 10 || (edge_count - thr_rst_edge) % THR_TICK_RESET > 30) @(negedge clk);
  b = arm(2'd3, 0, TMPL_NO_FIELDS, 0, 1'b1);
  wait_tag_idle(2'd3);
  thr_tick_write_latency(latency);
  while ((edge_count - thr_rst_edge) % THR_TICK_RESET < 150 || (edge_count - thr_rst_edge) % THR_TICK_RESET > 200) @(negedge clk);

  // the write, then ARMs around the visit after its tick and around the visit of the next tick
  @(negedge clk);
  called = edge_count;
  write_edge = called + latency;
  visit = write_edge + 2;
  thr_tick_probes(visit, '{2'd0, 2'd1, 2'd2}, "first tick", first);
  thr_tick_probes(visit + 64, '{2'd3, 2'd0, 2'd1}, "second tick", second);
  axil.write_ok(REG_THR_TICK_CYCLES, 64);
  if (thr_b_rise != write_edge) tb_error($sformatf("tick write answered on edge %0d, aimed at %0d", thr_b_rise, write_edge));
  $display("THR_TICK_CYCLES lowered to 64 on edge %0d at count %0d, visits expected on edges %0d and %0d", write_edge,
           (write_edge - thr_rst_edge) % THR_TICK_RESET, visit, visit + 64);
  for (int i = 0; i < 3; i++) begin
    wait_numbered(first[i]);
    wait_numbered(second[i]);
  end
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));
  thr_settle();
  thr_tick_judge(first, visit, "first tick after the lowering write");
  thr_tick_judge(second, visit + 64, "second tick after the lowering write");
  check_counters(1, "end of test");
endtask

// T9: RETURNS ABOVE A LOWERED BURST

// Expected free count, read when nothing moves
task automatic thr_tokens_expect(int s, int want, string what);
  int tokens;
  thr_read_tokens(s, tokens, what);
  if (tokens != want) tb_error($sformatf("%s: session %0d THR_TOKENS reads %0d, %0d expected", what, s, tokens, want));
endtask

// Probe ARM with its commit, and its expected outcome in the engine
task automatic thr_probe(int s, bit [1:0] tag, bit want_throttled, string what);
  mst_strat_beat b;
  b = arm(tag, s, TMPL_NO_FIELDS, 0, 1'b1);
  wait_tag_idle(tag);
  drain(50);
  if (!sb.thr.observed.exists(b.arm_serial)) tb_error($sformatf("%s: no status seen for the probe", what));
  else if ((sb.thr.observed[b.arm_serial] != 0) != want_throttled)
    tb_error($sformatf("%s: the probe is %s in the engine, %s expected", what,
                       sb.thr.observed[b.arm_serial] ? "REJ_THROTTLED" : "not throttled",
                       want_throttled ? "REJ_THROTTLED" : "not throttled"));
endtask

// Burst 8 with no refill in the test. Three orders hold tokens when the burst is lowered to 1, so F
// is 0 and the level 3. The first two returns would lift the level above 1 and are dropped, and
// the third is kept. Then four orders are held at burst 4, the burst is lowered to 2, and one
// session reset ends all four on one edge: two returns fit under the burst and two are dropped.
task automatic test_thr_burst_drop();
  mst_strat_beat held[4], b;
  longint start_edge, answer_edge;
  thr_env(1, 1'b0);
  thr_setup(0, 8, 65535);
  for (int t = 0; t < 3; t++) begin
    held[t] = arm(2'(t), 0, TMPL_BIN);
    wait_numbered(held[t]);
  end
  wait_edges(8);
  thr_tokens_expect(0, 5, "three orders held at burst 8");
  thr_write_ok(0, THR_REG_BURST, 1);
  wait_edges(8);
  thr_tokens_expect(0, 0, "burst lowered to 1 under three holds");
  thr_probe(0, 2'd3, 1'b1, "three holds above burst 1");
  for (int t = 0; t < 3; t++) begin
    b = ctrl(2'(t), 0, 1'b0, 1'b1);
    wait_tag_idle(2'(t));
    drain(50);
    thr_tokens_expect(0, (t == 2) ? 1 : 0, $sformatf("return %0d under burst 1", t + 1));
    thr_probe(0, 2'd3, t != 2, $sformatf("after return %0d under burst 1", t + 1));
  end
  thr_settle();
  for (int t = 0; t < 3; t++) thr_expect(held[t], THR_PASS, "held order");

  // four returns on one edge
  thr_write_ok(0, THR_REG_BURST, 4);
  thr_write_ok(0, THR_REG_EN, 0);
  thr_write_ok(0, THR_REG_EN, 1);
  for (int t = 0; t < 4; t++) begin
    held[t] = arm(2'(t), 0, TMPL_BIN);
    wait_numbered(held[t]);
  end
  wait_edges(8);
  thr_tokens_expect(0, 0, "four orders held at burst 4");
  thr_write_ok(0, THR_REG_BURST, 2);
  wait_edges(8);
  thr_tokens_expect(0, 0, "burst lowered to 2 under four holds");
  reset_by_abort(0, start_edge, answer_edge);
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t));
  thr_settle();
  thr_tokens_expect(0, 2, "four returns on one edge under burst 2");
  if (sb.outcome_count[MST_ST_SESS_RESET] != 4)
    tb_error($sformatf("%0d session-reset statuses, 4 expected", sb.outcome_count[MST_ST_SESS_RESET]));
  $display("burst drop: %0d returns dropped in the model, %0d kept", sb.thr.early.dropped[0], sb.thr.early.returned[0] - sb.thr.early.dropped[0]);
  if (sb.thr.early.dropped[0] != 4) tb_error($sformatf("the model dropped %0d returns, the case makes 4", sb.thr.early.dropped[0]));
  check_counters(1, "end of test");
endtask

// REGISTERS

task automatic thr_write_expect(int s, int which, bit [31:0] value, bit [1:0] want, string what, bit [3:0] strb = 4'hf);
  bit [1:0] resp;
  thr_write(s, which, value, resp, strb);
  if (resp != want) tb_error($sformatf("%s: answered %0d, %0d expected", what, resp, want));
endtask

task automatic thr_read_expect(bit [19:0] addr, bit [31:0] want, string what);
  bit [31:0] v;
  axil.read_ok(addr, v);
  if (v != want) tb_error($sformatf("%s: reads %0d, %0d expected", what, v, want));
endtask

// Every THR_* register written and read back in the session's present state
task automatic thr_write_in_state(int s, int salt, output bit [3:0] state);
  int tokens;
  session_state(s, state);
  thr_write_expect(s, THR_REG_BURST, 10 + salt, MST_RESP_OKAY, $sformatf("THR_BURST in state %0d", state));
  thr_write_expect(s, THR_REG_PERIOD, 100 + salt, MST_RESP_OKAY, $sformatf("THR_PERIOD in state %0d", state));
  thr_write_expect(s, THR_REG_HOST, salt % 2, MST_RESP_OKAY, $sformatf("THR_HOST in state %0d", state));
  thr_write_expect(s, THR_REG_EN, (salt + 1) % 2, MST_RESP_OKAY, $sformatf("THR_EN in state %0d", state));
  thr_read_expect(session_reg(s, REG_S_THR_BURST), 10 + salt, $sformatf("THR_BURST in state %0d", state));
  thr_read_expect(session_reg(s, REG_S_THR_PERIOD), 100 + salt, $sformatf("THR_PERIOD in state %0d", state));
  thr_read_expect(session_reg(s, REG_S_THR_HOST), salt % 2, $sformatf("THR_HOST in state %0d", state));
  thr_read_expect(session_reg(s, REG_S_THR_EN), (salt + 1) % 2, $sformatf("THR_EN in state %0d", state));
  thr_read_tokens(s, tokens, $sformatf("THR_TOKENS in state %0d", state));
endtask

task automatic test_thr_registers();
  bit [3:0] state;
  bit [15:0] states_seen;
  int tokens;
  for (int s = 0; s < 64; s += 21) thr_check_reset_values(s, "after power-on");
  thr_env(2, 1'b0, THR_TICK_RESET);

  // refused values leave the register as it was
  thr_write_expect(0, THR_REG_BURST, 0, MST_RESP_SLVERR, "THR_BURST of 0");
  thr_write_expect(0, THR_REG_BURST, 1024, MST_RESP_SLVERR, "THR_BURST of 1,024, whose bits 9:0 are 0");
  thr_write_expect(0, THR_REG_BURST, 0, MST_RESP_SLVERR, "THR_BURST made 0 by its byte strobe", 4'b0001);
  thr_read_expect(session_reg(0, REG_S_THR_BURST), THR_BURST_RESET, "THR_BURST after refused writes");
  thr_write_expect(0, THR_REG_PERIOD, 0, MST_RESP_SLVERR, "THR_PERIOD of 0");
  thr_write_expect(0, THR_REG_PERIOD, 32'h0001_0000, MST_RESP_SLVERR, "THR_PERIOD of 65,536, whose bits 15:0 are 0");
  thr_read_expect(session_reg(0, REG_S_THR_PERIOD), THR_PERIOD_RESET, "THR_PERIOD after refused writes");
  for (int v = 0; v < 64; v += 21) begin
    bit [1:0] resp;
    axil.write(REG_THR_TICK_CYCLES, v, resp);
    if (resp != MST_RESP_SLVERR) tb_error($sformatf("THR_TICK_CYCLES of %0d answered %0d", v, resp));
  end
  thr_tick_write(64);
  thr_read_expect(REG_THR_TICK_CYCLES, 64, "THR_TICK_CYCLES of 64");
  begin
    bit [1:0] resp;
    axil.write(REG_THR_TICK_CYCLES, 63, resp);
    if (resp != MST_RESP_SLVERR) tb_error($sformatf("THR_TICK_CYCLES of 63 answered %0d", resp));
  end
  thr_read_expect(REG_THR_TICK_CYCLES, 64, "THR_TICK_CYCLES after a refused 63");
  axil.write_ok(REG_THR_TICK_CYCLES, 65535);
  thr_read_expect(REG_THR_TICK_CYCLES, 65535, "THR_TICK_CYCLES of 65,535");

  // extreme values that are taken
  thr_write_expect(1, THR_REG_BURST, 1, MST_RESP_OKAY, "THR_BURST of 1");
  thr_read_expect(session_reg(1, REG_S_THR_BURST), 1, "THR_BURST of 1");
  thr_write_expect(1, THR_REG_BURST, 1023, MST_RESP_OKAY, "THR_BURST of 1,023");
  thr_read_expect(session_reg(1, REG_S_THR_BURST), 1023, "THR_BURST of 1,023");
  thr_write_expect(1, THR_REG_PERIOD, 1, MST_RESP_OKAY, "THR_PERIOD of 1");
  thr_write_expect(1, THR_REG_PERIOD, 65535, MST_RESP_OKAY, "THR_PERIOD of 65,535");
  thr_read_expect(session_reg(1, REG_S_THR_PERIOD), 65535, "THR_PERIOD of 65,535");
  thr_write_expect(1, THR_REG_BURST, 255, MST_RESP_OKAY, "THR_BURST of 255");
  thr_write_expect(1, THR_REG_BURST, 32'h0000_0300, MST_RESP_OKAY, "THR_BURST byte 1 merged into 255", 4'b0010);
  thr_read_expect(session_reg(1, REG_S_THR_BURST), 32'h3ff, "THR_BURST after a byte write");
  thr_write_expect(1, THR_REG_BURST, 32'h401, MST_RESP_OKAY, "THR_BURST of 0x401, whose bits 9:0 are 1");
  thr_read_expect(session_reg(1, REG_S_THR_BURST), 1, "THR_BURST after 0x401");
  thr_write_expect(1, THR_REG_BURST, 1023, MST_RESP_OKAY, "THR_BURST of 1,023");
  thr_write_expect(1, THR_REG_EN, 1, MST_RESP_OKAY, "THR_EN");
  thr_read_tokens(1, tokens, "enabled with a burst of 1,023");

  // writes in the states that the sessions pass through: ESTABLISHED, CLOSE-WAIT, LAST-ACK or
  // CLOSED, LISTEN, FIN-WAIT, TIME-WAIT and SYN-SENT
  states_seen = 0;
  thr_write_in_state(0, 1, state);
  states_seen[state] = 1'b1;
  peer.send_fin(0, edge_count);
  wait_edges(400);
  thr_write_in_state(0, 2, state);
  states_seen[state] = 1'b1;
  session_command(0, MST_CMD_CLOSE, 32'd0, 1'b0);
  sb.sendable[0] = 1'b0;
  thr_write_in_state(0, 3, state);
  states_seen[state] = 1'b1;
  wait_edges(400);
  thr_write_in_state(0, 4, state);
  states_seen[state] = 1'b1;
  session_command(0, MST_CMD_LISTEN, 32'd0, 1'b0);
  thr_write_in_state(0, 5, state);
  states_seen[state] = 1'b1;
  session_command(0, MST_CMD_ABORT, 32'd0, 1'b0);
  thr_write_in_state(0, 6, state);
  states_seen[state] = 1'b1;
  session_command(1, MST_CMD_CLOSE, 32'd0, 1'b0);
  sb.sendable[1] = 1'b0;
  thr_write_in_state(1, 7, state);
  states_seen[state] = 1'b1;
  for (int k = 0; k < 20 && state != TCP_TIME_WAIT; k++) begin
    wait_edges(100);
    session_state(1, state);
  end
  thr_write_in_state(1, 8, state);
  states_seen[state] = 1'b1;

  // SYN-SENT, held there by a peer that answers nothing
  session_setup(2, 1'b0, 1'b0, 1'b0);
  peer.conn[2].scripted = 1'b1;
  session_command(2, MST_CMD_OPEN, 32'h6b00_0000, 1'b1);
  thr_write_in_state(2, 9, state);
  states_seen[state] = 1'b1;
  session_command(2, MST_CMD_ABORT, 32'd0, 1'b0);
  peer.conn[2].scripted = 1'b0;
  $display("THR_* written in session states %b", states_seen);
  if (states_seen[TCP_ESTABLISHED] == 0 || states_seen[TCP_CLOSE_WAIT] == 0 || states_seen[TCP_CLOSED] == 0 ||
      states_seen[1] == 0 || states_seen[TCP_TIME_WAIT] == 0 || states_seen[TCP_SYN_SENT] == 0)
    tb_error($sformatf("THR_* writes missed a state, states seen %b", states_seen));
  thr_settle();
endtask

// T10: HOST SEGMENT QUEUED BEHIND A SERVED ONE

localparam int BEHIND_PERIOD    = 6;
localparam int BEHIND_CASE_BULK = 8;      // 1,460-byte segments of session 1 ahead of H1 in the first case
localparam int BEHIND_TRIES     = 4;      // placements per aim at most
localparam int BEHIND_BUDGET    = 56;     // placements in all at most, about 5,000 edges each
localparam int BEHIND_H1        = 400;
localparam int BEHIND_H2        = 72;
localparam int BEHIND_H3        = 80;
localparam int BEHIND_H3_AFTER  = 600;    // edges from R to the doorbell of H3
localparam int BEHIND_SLACK     = 16;     // edges from a segment's last payload beat until it is queued, at most

// Anchors of a placement: R falls 'offset' edges after H1's start word, after its terminate word,
// or after the doorbell of the segments (before anything of session 0 is queued)
typedef enum int {BEHIND_START, BEHIND_END, BEHIND_DOORBELL} behind_anchor_t;

typedef struct {
  int        length;
  bit [63:0] address;
  longint    doorbell;
  longint    last_beat;
  longint    start_edge;
  longint    end_edge;
} behind_segment_t;

typedef struct {
  behind_anchor_t anchor;
  int             offset;
  int             bulk;
  longint         refill;
  longint         next_refill;
  longint         doorbell;
  longint         queued;
  int             latency;      // doorbell to H1's start word
  int             frame_edges;  // H1's start word to its terminate word
  longint         start_edge;
  longint         end_edge;
  string          where;
  thr_result_t    model;
  bit             refused;
  bit             seen;
} behind_row_t;

// Payload read bursts of the DMA, which keeps one open at a time, with the edge of their last beat
typedef struct {
  bit [63:0] first_byte;
  bit [63:0] last_byte;
  longint    last_edge;
} behind_burst_t;

bit [63:0]     behind_ar_first[$];
bit [63:0]     behind_ar_last[$];
behind_burst_t behind_bursts[$];
bit            behind_watch;

// Forked by the test alone, because a process of the module's own would move the random seeds of
// every other test
task automatic behind_monitor();
  forever begin
    @(posedge clk);
    if (rst_bus) begin
      behind_ar_first.delete();
      behind_ar_last.delete();
    end else if (behind_watch) begin
      if (axi_arvalid === 1'b1 && axi_arready === 1'b1) begin
        behind_ar_first.push_back(axi_araddr);
        behind_ar_last.push_back(axi_araddr + 64'(axi_arlen) * 16 + 15);
      end
      if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rlast === 1'b1 && behind_ar_first.size() > 0)
        behind_bursts.push_back('{behind_ar_first.pop_front(), behind_ar_last.pop_front(), edge_count + 1});
    end
  end
endtask

// The buffer that host_segment_submit will give the next payload
function automatic bit [63:0] behind_address(int length);
  if (tx_data_next + length + 16 > TX_DATA_ADDR + TX_DATA_BYTES) tx_data_next = TX_DATA_ADDR;
  return tx_data_next;
endfunction

task automatic behind_submit(int s, int length, bit ring_doorbell, output behind_segment_t g);
  g.length = length;
  g.address = behind_address(length);
  g.doorbell = -1;
  g.last_beat = -1;
  g.start_edge = -1;
  g.end_edge = -1;
  host_segment_submit(s, host_payload(length, s), 8'h08, 1'b0, 0, ring_doorbell);
endtask

// Edge of the last beat of the read that brought the segment's last payload byte
function automatic longint behind_last_beat(behind_segment_t g);
  bit [63:0] last;
  last = g.address + 64'(g.length) - 1;
  for (int i = behind_bursts.size() - 1; i >= 0; i--)
    if (behind_bursts[i].first_byte <= last && behind_bursts[i].last_byte >= last && behind_bursts[i].last_edge > g.doorbell)
      return behind_bursts[i].last_edge;
  return -1;
endfunction

// Good frame of session s with this payload length whose start word left after 'after'
function automatic int behind_frame(int s, int length, longint after);
  foreach (sb.kept[i]) begin
    parsed_t p;
    if (sb.kept[i].status != FRAME_GOOD || sb.kept[i].start_edge <= after) continue;
    p = parse_frame(sb.kept[i].without_fcs());
    if (p.ok && sb.session_of(p) == s && p.payload_len == length) return i;
  end
  return -1;
endfunction

task automatic behind_wait_frame(int s, ref behind_segment_t g, input string what, input int timeout = 20000);
  int i;
  i = -1;
  repeat (timeout / 16) begin
    i = behind_frame(s, g.length, g.doorbell);
    if (i >= 0) break;
    wait_edges(16);
  end
  if (i < 0) begin
    tb_error($sformatf("%s: never seen on the wire", what));
    return;
  end
  g.start_edge = sb.kept[i].start_edge;
  g.end_edge = sb.kept[i].end_edge;
  g.last_beat = behind_last_beat(g);
  if (g.last_beat < 0) tb_error($sformatf("%s: the read of its last payload byte was not seen", what));
endtask

// Posts a segment to the model: prepared between the first edge on which the model has a token for
// it and its start word
function automatic void behind_post(ref behind_segment_t g, input longint earliest, input string what);
  longint take;
  if (g.start_edge < 0 || g.last_beat < 0) return;
  take = sb.thr.first_host_token(0, earliest);
  if (take < 0 || take > g.start_edge - 1) begin
    tb_error($sformatf("%s: start word on edge %0d, but the model has no token for it before edge %0d", what, g.start_edge, take));
    take = g.start_edge - 1;
  end
  sb.thr.host_take(0, take, g.start_edge - 1);
  sb.thr.host_wait(0, 1'b0, take, g.start_edge - 1);
  sb.thr.host_spend(0, g.start_edge);
endfunction

function automatic string behind_refill(longint e);
  string where[3] = '{"is lost", "goes to F", "goes to C"};
  for (int i = 0; i < sb.thr.early.refill_edges[0].size(); i++)
    if (sb.thr.early.refill_edges[0][i] == e)
      return $sformatf("%s%s", where[sb.thr.early.refill_to[0][i]],
                       sb.thr.early.refill_toggled[0][i] ? " while a host segment waits, which toggles the phase bit" :
                                                          " with no host segment waiting");
  return "not made";
endfunction

// Where R falls around H1, as the top shows it
function automatic string behind_where(longint r, longint start_edge, longint end_edge, longint doorbell);
  if (r < doorbell) return "before session 0's segments are queued";
  if (r <= start_edge) return $sformatf("%0d edges before H1's start word", start_edge - r);
  if (r <= end_edge) return $sformatf("%0d edges into H1's frame", r - start_edge);
  return $sformatf("%0d edges after H1's terminate word", r - end_edge);
endfunction

// One placement. THR_EN is written 0 and 1 just after a visit of session 0, so the sixth visit R
// after the load is the first refill or, when the doorbell cannot be rung early enough for it, a
// later one. 'bulk' 1,460-byte segments of session 1 and then H1 and H2 of session 0 are queued
// so that R falls where the placement asks, H3 is queued 600 edges after R, and a probe ARM with
// its commit is aimed at the next refill R'. THR_EN is cleared once the probe has its status, so
// the segments still waiting leave without tokens.
task automatic behind_once(behind_anchor_t anchor, int offset, int bulk, int tag, int latency, int frame_edges,
                           ref int lead, output behind_row_t row);
  behind_segment_t h1, h2, h3;
  mst_strat_beat probe;
  longint visit, load, r, r_next, target, called, written;
  int write_latency, notes_early, notes_late;
  string what;

  row.anchor = anchor;
  row.offset = offset;
  row.bulk = bulk;
  row.seen = 1'b0;

  // load just after a visit of session 0
  @(negedge clk);
  called = edge_count;
  thr_write_ok(0, THR_REG_EN, 0);
  write_latency = int'(thr_b_rise - called);
  visit = thr_rst_edge + 1 + ((edge_count + write_latency + 8 - thr_rst_edge) / THR_TICK_RESET + 1) * THR_TICK_RESET;
  wait_until(visit + 2 - write_latency);
  thr_write_ok(0, THR_REG_EN, 1);
  load = thr_b_rise - 1;

  // R, and the doorbell that puts it at the placement's offset
  r = sb.thr.next_refill(0, load);
  forever begin
    case (anchor)
      BEHIND_START: target = r - offset - latency;
      BEHIND_END:   target = r - offset - frame_edges - latency;
      default:      target = r - offset;
    endcase
    if (target - lead > edge_count + 8) break;
    r = sb.thr.next_refill(0, r);
  end
  r_next = sb.thr.next_refill(0, r);
  row.refill = r;
  row.next_refill = r_next;
  what = $sformatf("R on edge %0d", r);
  probe = arm(2'(tag), 0, TMPL_NO_FIELDS, r_next, 1'b1);

  // session 1's bulk, H1 and H2 with one doorbell
  thr_hold = edge_count;
  behind_watch = 1'b1;
  wait_until(target - lead);
  called = edge_count;
  repeat (bulk) host_segment_submit(1, host_payload(1460, 1), 8'h08, 1'b0, 0, 1'b0);
  behind_submit(0, BEHIND_H1, 1'b0, h1);
  behind_submit(0, BEHIND_H2, 1'b1, h2);
  h1.doorbell = thr_b_rise;
  h2.doorbell = thr_b_rise;
  lead = int'(thr_b_rise - called);
  if (anchor != BEHIND_DOORBELL && r != sb.thr.next_refill(0, load) && r - THR_TICK_RESET * BEHIND_PERIOD >= h1.doorbell)
    tb_error($sformatf("%s: the refill before R came after the doorbell on edge %0d", what, h1.doorbell));

  // H3 about 600 edges after R, its doorbell being answered some 12 edges after the call
  wait_until(r + BEHIND_H3_AFTER - 12);
  behind_submit(0, BEHIND_H3, 1'b1, h3);
  h3.doorbell = thr_b_rise;

  // the probe on R', then the throttle off
  thr_aimed(probe, r_next, $sformatf("%s: probe on R'", what));
  wait_tag_idle(2'(tag));
  thr_write_ok(0, THR_REG_EN, 0);
  written = thr_b_rise - 1;

  behind_wait_frame(0, h1, $sformatf("%s: H1", what));
  behind_wait_frame(0, h2, $sformatf("%s: H2", what));
  behind_wait_frame(0, h3, $sformatf("%s: H3", what));
  wait_tx_consumed();
  repeat (20000) begin
    if (sb.host_queue[0].size() == 0 && sb.host_queue[1].size() == 0) break;
    @(negedge clk);
  end
  if (sb.host_queue[1].size() != 0) tb_error($sformatf("%s: %0d segments of session 1 never sent", what, sb.host_queue[1].size()));

  // the model's view of the three segments of session 0
  notes_early = sb.thr.early.notes.size();
  notes_late = sb.thr.late.notes.size();
  // A segment is queued once its last payload beat is taken, because its sum and its read status
  // are known only then
  sb.thr.host_wait(0, 1'b1, h1.last_beat, h1.last_beat + BEHIND_SLACK);
  sb.thr.host_wait(0, 1'b1, h2.last_beat, h2.last_beat + BEHIND_SLACK);
  sb.thr.host_wait(0, 1'b1, h3.last_beat, h3.last_beat + BEHIND_SLACK);
  behind_post(h1, h1.last_beat + 1, $sformatf("%s: H1", what));
  behind_post(h2, (h2.last_beat + 1 > h1.start_edge) ? h2.last_beat + 1 : h1.start_edge, $sformatf("%s: H2", what));
  behind_post(h3, (h3.last_beat + 1 > h2.start_edge) ? h3.last_beat + 1 : h2.start_edge, $sformatf("%s: H3", what));
  thr_hold = -1;
  behind_watch = 1'b0;
  behind_bursts.delete();
  thr_settle();

  for (int i = notes_early; i < sb.thr.early.notes.size(); i++) tb_error($sformatf("%s: model: %s", what, sb.thr.early.notes[i]));
  for (int i = notes_late; i < sb.thr.late.notes.size(); i++) tb_error($sformatf("%s: model, late copy: %s", what, sb.thr.late.notes[i]));
  row.doorbell = h1.doorbell;
  row.queued = h1.last_beat + BEHIND_SLACK;
  row.latency = int'(h1.start_edge - h1.doorbell);
  row.frame_edges = int'(h1.end_edge - h1.start_edge);
  row.start_edge = h1.start_edge;
  row.end_edge = h1.end_edge;
  row.where = behind_where(r, h1.start_edge, h1.end_edge, h1.doorbell);
  row.model = sb.thr.result(probe.arm_serial);
  row.seen = sb.thr.observed.exists(probe.arm_serial);
  row.refused = row.seen && sb.thr.observed[probe.arm_serial] != 0;
  $display("%s (%s): doorbell %0d aimed at %0d, lead %0d, H1 start word %0d, terminate %0d, H2 start word %0d, H3 doorbell %0d and start word %0d, R' %0d, throttle off on %0d",
           what, row.where, h1.doorbell, target, lead, h1.start_edge, h1.end_edge, h2.start_edge, h3.doorbell, h3.start_edge, r_next, written);
  $display("%s: last payload beats of H1 %0d, H2 %0d, H3 %0d. Model: the refill on R %s. The refill on R' %s. Probe %s. Engine: probe %s", what,
           h1.last_beat, h2.last_beat, h3.last_beat, behind_refill(r), behind_refill(r_next), row.model.name(),
           !row.seen ? "without status" : row.refused ? "REJ_THROTTLED" : "not throttled");
  if (!row.seen) tb_error($sformatf("%s: no status seen for the probe", what));
  else if (row.model == THR_UNDETERMINED || row.model == THR_PENDING)
    tb_error($sformatf("%s: the model leaves the probe %s, the case does not decide it", what, row.model.name()));
  else if (row.refused != (row.model == THR_THROTTLED))
    tb_error($sformatf("%s, %s: the refill on R %s. The refill on R' (edge %0d) %s, so the probe ARM on R' must be %s, and the engine has it %s",
                       what, row.where, behind_refill(r), r_next, behind_refill(r_next),
                       (row.model == THR_THROTTLED) ? "REJ_THROTTLED" : "taken",
                       row.refused ? "REJ_THROTTLED" : "taken"));
endtask

// Edges from the placement's anchor to R
function automatic int behind_reached(behind_row_t row);
  case (row.anchor)
    BEHIND_START: return int'(row.refill - row.start_edge);
    BEHIND_END:   return int'(row.refill - row.end_edge);
    default:      return int'(row.refill - row.doorbell);
  endcase
endfunction

// The value measured most often, or 'otherwise' before any
function automatic int behind_mode(int seen[int], int otherwise);
  int best, count;
  best = otherwise;
  count = 0;
  foreach (seen[v])
    if (seen[v] > count) begin
      best = v;
      count = seen[v];
    end
  return best;
endfunction

task automatic test_thr_host_behind();
  behind_anchor_t anchors[$];
  int offsets[$], bulks[$], tolerances[$];
  behind_row_t rows[$];
  int latency_case[int], latency_sweep[int], frame_lengths[int], lead, wrong, early, late_prep, on_wire, just_after, passes, throttles;
  thr_env(2, 1'b0, THR_TICK_RESET, 1'b1);
  fork
    behind_monitor();
  join_none

  // burst 1, a refill every sixth visit, host segments take tokens. THR_EN is written per placement.
  thr_write_ok(0, THR_REG_BURST, 1);
  thr_write_ok(0, THR_REG_PERIOD, BEHIND_PERIOD);
  thr_write_ok(0, THR_REG_HOST, 1);

  // The first placement is the case with eight segments of session 1 ahead and R 31 edges after H1's
  // start word. The second puts R before anything of session 0 is queued, so R' goes to F and the
  // probe is taken. The sweep then has one segment of session 1 ahead of H1, which holds H1 off the
  // link for a frame with a start word that moves by a few edges at most.
  anchors = '{BEHIND_START, BEHIND_DOORBELL,
              BEHIND_START, BEHIND_START, BEHIND_START, BEHIND_START, BEHIND_START, BEHIND_START, BEHIND_START,
              BEHIND_START, BEHIND_START, BEHIND_START, BEHIND_START,
              BEHIND_END, BEHIND_END, BEHIND_END, BEHIND_END, BEHIND_END, BEHIND_END, BEHIND_END};
  offsets = '{31, -60,
              -100, -40, -20, -8, -4, -2, -1,
              0, 1, 16, 31,
              -1, 0, 1, 2, 3, 4, 8};
  bulks = '{BEHIND_CASE_BULK, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  tolerances = '{1000, 1000, 10, 5, 3, 1, 0, 0, 0, 0, 0, 3, 5, 0, 0, 0, 0, 0, 0, 2};
  lead = 60;

  // The doorbell to H1's start word moves with the state of the link and the ticks by a few edges
  // from one placement to the next, so an aim is tried again when it is missed. The estimates are
  // the values measured most often.
  latency_case[2090] = 1;
  foreach (anchors[i]) begin
    for (int attempt = 0; attempt < BEHIND_TRIES && rows.size() < BEHIND_BUDGET; attempt++) begin
      behind_row_t row;
      int reached;
      behind_once(anchors[i], offsets[i], bulks[i], rows.size() % 4,
                  (bulks[i] == 1) ? behind_mode(latency_sweep, 423) : behind_mode(latency_case, 2090),
                  behind_mode(frame_lengths, 58), lead, row);
      rows.push_back(row);
      if (bulks[i] == 1) latency_sweep[row.latency] = latency_sweep.exists(row.latency) ? latency_sweep[row.latency] + 1 : 1;
      frame_lengths[row.frame_edges] = frame_lengths.exists(row.frame_edges) ? frame_lengths[row.frame_edges] + 1 : 1;
      reached = behind_reached(row);
      if (reached >= offsets[i] - tolerances[i] && reached <= offsets[i] + tolerances[i]) break;
    end
  end

  // every placement, and what the sweep reached
  wrong = 0;
  early = 0;
  late_prep = 0;
  on_wire = 0;
  just_after = 0;
  passes = 0;
  throttles = 0;
  foreach (rows[i]) begin
    bit bad;
    longint r;
    r = rows[i].refill;
    bad = !rows[i].seen || rows[i].model == THR_UNDETERMINED || rows[i].refused != (rows[i].model == THR_THROTTLED);
    if (bad) wrong++;
    if (rows[i].model == THR_PASS) passes++;
    if (rows[i].model == THR_THROTTLED) throttles++;
    if (r > rows[i].queued && r <= rows[i].start_edge - 16) early++;
    else if (r > rows[i].start_edge - 4 && r <= rows[i].start_edge) late_prep++;
    else if (r > rows[i].start_edge && r <= rows[i].end_edge) on_wire++;
    else if (r > rows[i].end_edge && r <= rows[i].end_edge + 3) just_after++;
    $display("placement %2d: %0d ahead, R - H1 start word %5d, R - terminate %5d, model %-13s engine %-13s %s", i, rows[i].bulk,
             r - rows[i].start_edge, r - rows[i].end_edge, rows[i].model.name(),
             !rows[i].seen ? "no status" : rows[i].refused ? "REJ_THROTTLED" : "not throttled", bad ? "WRONG" : "ok");
  end
  $display("host behind: %0d placements, %0d wrong. R with H1 queued and 16 or more edges before its start word in %0d, in the 4 edges up to it in %0d, in its frame in %0d, in the 3 edges after it in %0d",
           rows.size(), wrong, early, late_prep, on_wire, just_after);
  if (early < 2 || late_prep < 2 || on_wire < 4 || just_after < 2)
    tb_error("the sweep did not place R often enough in each part of H1's way to the wire");
  if (passes == 0 || throttles == 0) tb_error($sformatf("the model took %0d probes and refused %0d, both needed", passes, throttles));
  host_final_check();
endtask

// DISPATCH
task automatic run_throttle(input string name, output bit found);
  found = 1'b1;
  case (name)
    "thr_last_token":  fork test_thr_last_token(); join
    "thr_returns":     fork test_thr_returns(); join
    "thr_spend_edge":  fork test_thr_spend_edge(); join
    "thr_burst_held":  fork test_thr_burst_held(); join
    "thr_host_race":   fork test_thr_host_race(); join
    "thr_host_share":  fork test_thr_host_share(); join
    "thr_host_spend_edge": fork test_thr_host_spend_edge(); join
    "thr_from_reset":  fork test_thr_from_reset(); join
    "thr_mid_traffic": fork test_thr_mid_traffic(); join
    "thr_host_persist": fork test_thr_host_persist(); join
    "thr_counters":    fork test_thr_counters(); join
    "thr_return_edge": fork test_thr_return_edge(); join
    "thr_tick_lowered": fork test_thr_tick_lowered(); join
    "thr_burst_drop":  fork test_thr_burst_drop(); join
    "thr_registers":   fork test_thr_registers(); join
    "thr_host_behind": fork test_thr_host_behind(); join
    default:           found = 1'b0;
  endcase
endtask
