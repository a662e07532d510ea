// SPECULATIVE ORDERS CUT BY A SESSION RESET

localparam int TMPL_LONG       = 6;   // 256 payload bytes without late fields
localparam int TMPL_TWO_BLOCKS = 7;   // 200 payload bytes without late fields
localparam [19:0] REG_S_CWND    = 20'h50;

// Host abort of session s, written with the model's reset edge set on the edge the write starts.
// The command cannot act before its write is accepted, and it has acted by the response.
task automatic reset_by_abort(int s, output longint start_edge, output longint answer_edge);
  start_edge = edge_count;
  sb.session_reset(s, start_edge);
  axil.write_ok(REG_CMD, {16'd0, 2'd0, 6'(s), 5'd0, 3'(MST_CMD_ABORT)});
  answer_edge = edge_count;
endtask

// After the reset SND.UNA is SND.NXT, which the cut orders never moved. The engine's reset
// segment carries the same SEQ, and the peer holds no byte of the cut orders.
task automatic check_after_reset(int s, int kept_from, int stream_before, string what);
  bit [31:0] una;
  int resets;
  session_snd_una(s, una);
  if (una != sb.snd_nxt[s]) tb_error($sformatf("%s: SND.UNA %08h after the reset, model SND.NXT %08h", what, una, sb.snd_nxt[s]));
  resets = 0;
  for (int i = kept_from; i < sb.kept.size(); i++) begin
    parsed_t p;
    if (sb.kept[i].status != FRAME_GOOD) continue;
    p = parse_frame(sb.kept[i].without_fcs());
    if (!p.ok || sb.session_of(p) != s || !p.h.flags[MST_TCP_RST]) continue;
    resets++;
    if (p.h.seq != sb.snd_nxt[s]) tb_error($sformatf("%s: reset segment SEQ %08h, model SND.NXT %08h", what, p.h.seq, sb.snd_nxt[s]));
  end
  if (resets != 1) tb_error($sformatf("%s: %0d reset segments of session %0d, 1 expected", what, resets, s));
  if (peer.conn[s].stream_len != stream_before)
    tb_error($sformatf("%s: peer holds %0d bytes of session %0d, %0d before the cut orders", what, peer.conn[s].stream_len, s,
                       stream_before));
endtask

// Frames of session s started from kept index 'from' on, good or cut
function automatic int session_frames(int s, int from);
  int n;
  n = 0;
  for (int i = from; i < sb.kept.size(); i++) begin
    parsed_t p;
    p = parse_frame(sb.kept[i].data);
    if (p.ok && sb.session_of(p) == s) n++;
  end
  return n;
endfunction

task automatic reopen_and_send(int s, bit [31:0] iss, string what);
  mst_strat_beat last;
  int sent;
  session_open(s, iss);
  sent = sb.order_frames;
  wait_tag_free(2'd0);
  send_order(2'd0, s, TMPL_LONG, last);
  wait_tag_free(2'd0);
  drain(100);
  if (sb.order_frames != sent + 1 || sb.snd_nxt[s] != iss + 1 + 256)
    tb_error($sformatf("%s: order after the reopen not sent, SND.NXT %08h", what, sb.snd_nxt[s]));
endtask

// Session 0 is speculative and sessions 1 to 3 conservative. In the first case a committed
// speculative order of 256 bytes is on the wire and a second one waits for its decision when the
// host aborts the session. In the second case an uncommitted speculative order waits for the link
// behind 256-byte orders of the other three sessions.
task automatic test_spec_session_reset();
  mst_strat_beat a, b;
  mst_wire_frame w;
  longint reset_edge, answer_edge, decide;
  int kept_from, stream_before, reset_count, sent;
  setup_sessions(4, 1'b1, 32'h3a00_0000, 1'b0, 64'b1110);
  for (int s = 0; s < 4; s++) template_must_load(s, TMPL_LONG, order_template(256));
  sb.keep_frames = 1'b1;
  axil.write_ok(REG_CMD_ARG, 32'd0);
  reset_count = 0;

  // a speculative order of the same template must leave whole first
  send_order(2'd0, 0, TMPL_LONG, b);
  wait_tag_free(2'd0);
  drain(100);

  // on the wire, with the next order waiting for its decision
  kept_from = sb.kept.size();
  stream_before = peer.conn[0].stream_len;
  pcs.tx_starts.delete();
  a = arm(2'd0, 0, TMPL_LONG, edge_count + 3, 1'b1);
  b = arm(2'd1, 0, TMPL_LONG, edge_count + 4);
  wait_start(w);
  if (w != null) begin
    wait_beat(b);
    reset_by_abort(0, reset_edge, answer_edge);
    decide = w.start_edge + commit_deadline(sb.cfg[0], 256, w.lane4);
    $display("on the wire: start word on edge %0d, reset written from edge %0d, answered on %0d, decision due on %0d",
             w.start_edge, reset_edge, answer_edge, decide);
    if (reset_edge <= w.start_edge || answer_edge >= decide)
      tb_error("the reset did not fall between the start word and the good decision");
  end
  wait_tag_free(2'd0);
  wait_tag_free(2'd1);
  drain(100);
  reset_count += 2;
  if (sb.outcome_count[MST_ST_SESS_RESET] != reset_count)
    tb_error($sformatf("%0d session-reset statuses, %0d expected", sb.outcome_count[MST_ST_SESS_RESET], reset_count));
  if (sb.frames_bad != 1) tb_error($sformatf("%0d frames ended with an error, the cut order's only expected", sb.frames_bad));
  check_after_reset(0, kept_from, stream_before, "on the wire");
  reopen_and_send(0, 32'h3e00_0000, "on the wire");

  // waiting for the link behind three long frames of other sessions
  kept_from = sb.kept.size();
  stream_before = peer.conn[0].stream_len;
  sent = sb.order_frames;
  for (int s = 1; s < 4; s++) wait_tag_free(2'(s));
  for (int s = 1; s < 4; s++) b = arm(2'(s), s, TMPL_LONG, edge_count + 3 + s, 1'b1);
  a = arm(2'd0, 0, TMPL_LONG, edge_count + 7);
  wait_beat(a);

  // the scoreboard takes the ARM only once its edge has passed
  wait_edges(2);
  reset_by_abort(0, reset_edge, answer_edge);
  $display("waiting: ARM on edge %0d, reset written from edge %0d, answered on %0d", a.accepted_edge, reset_edge, answer_edge);
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  drain(200);
  reset_count += 1;
  if (sb.outcome_count[MST_ST_SESS_RESET] != reset_count)
    tb_error($sformatf("%0d session-reset statuses, %0d expected", sb.outcome_count[MST_ST_SESS_RESET], reset_count));
  if (sb.order_frames != sent + 3) tb_error($sformatf("%0d orders of the other sessions sent, 3 expected", sb.order_frames - sent));
  if (session_frames(0, kept_from) != 1) tb_error("the waiting order of session 0 started, or its reset segment is missing");
  check_after_reset(0, kept_from, stream_before, "waiting");
  reopen_and_send(0, 32'h3f00_0000, "waiting");
  check_counters(4, "end of test");
endtask

// ORDER RESERVE RUN DRY

// Host segments of 1,460 bytes take 12 blocks each. With the reserve at 8 blocks, 170 of them
// leave exactly 8 of the 2,048 blocks free, so the buffer and the reserve run dry together.
localparam int RESERVE_BLOCKS   = 8;
localparam int RESERVE_SEGMENTS = 170;
localparam int RESERVE_LENGTH   = 1460;

function automatic int completions_seen();
  int n;
  n = 0;
  foreach (events_got[i]) if (events_got[i].kind == EVENT_TX_DONE) n++;
  return n;
endfunction

task automatic window_registers(int s, output bit [31:0] values[3]);
  axil.read_ok(session_reg(s, REG_S_SND_UNA), values[0]);
  axil.read_ok(session_reg(s, REG_S_SND_WND), values[1]);
  axil.read_ok(session_reg(s, REG_S_CWND), values[2]);
endtask

// An ARM that must be refused for blocks, with SND.UNA, SND.WND and cwnd read around it
task automatic refused_arm(bit [1:0] tag, int s, int t);
  mst_strat_beat a;
  bit [31:0] earlier[3], later[3];
  int refused;
  window_registers(s, earlier);
  refused = sb.outcome_count[MST_ST_REJ_BLOCKS];
  wait_tag_free(tag);
  a = arm(tag, s, t);
  wait_tag_free(tag);
  wait_edges(20);
  if (sb.outcome_count[MST_ST_REJ_BLOCKS] != refused + 1)
    tb_error($sformatf("ARM of template %0d on session %0d not refused for blocks", t, s));
  window_registers(s, later);
  foreach (earlier[i])
    if (earlier[i] != later[i])
      tb_error($sformatf("session %0d: register %0d moved from %08h to %08h across a refused ARM", s, i, earlier[i], later[i]));
endtask

// Speculative order of session s aborted in its payload
task automatic aborted_in_payload(bit [1:0] tag, int s);
  mst_strat_beat a, b;
  longint arm_edge;
  wait_tag_free(tag);
  arm_edge = edge_count + 3;
  a = arm(tag, s, TMPL_BIN, arm_edge);
  foreach (sb.tmpl[s][TMPL_BIN].field[i]) b = field(tag, s, i, random_value(sb.tmpl[s][TMPL_BIN], i), arm_edge + 1 + i);
  b = ctrl(tag, s, 1'b0, 1'b1, arm_edge + 3 + 9);
  wait_tag_free(tag);
endtask

// Order records of every ARM, refused ones included, and one good completion per host segment
task automatic reserve_records_check();
  bit seen[int];
  int completions;
  event_collect();
  completions = 0;
  foreach (events_got[i]) begin
    event_record_t got;
    order_record_t r;
    got = events_got[i];
    if (got.kind == EVENT_TX_DONE) begin
      completions++;
      if (got.session != 0 || got.status != 0)
        tb_error($sformatf("transmit completion %0d: session %0d status %0d", got.index, got.session, got.status));
      continue;
    end
    if (got.kind != EVENT_ORDER) continue;
    if (!sb.instr.records.exists(got.index)) begin
      tb_error($sformatf("order record for order %0d, which the model does not know", got.index));
      continue;
    end
    r = sb.instr.records[got.index];
    seen[got.index] = 1'b1;
    if (got.session != r.session || got.status != r.status || got.tmpl != r.tmpl || got.arm_time != r.arm_ts ||
        got.first_time != r.first_ts || got.last_time != r.last_ts)
      tb_error($sformatf("order %0d record: session %0d status %0d template %0d times %0d %0d %0d, model %0d %0d %0d %0d %0d %0d",
                         got.index, got.session, got.status, got.tmpl, got.arm_time, got.first_time, got.last_time,
                         r.session, r.status, r.tmpl, r.arm_ts, r.first_ts, r.last_ts));
  end
  if (INSTR_EN != 0)
    foreach (sb.instr.records[id]) if (!seen.exists(id)) tb_error($sformatf("no order record for order %0d", id));
  if (completions != RESERVE_SEGMENTS) tb_error($sformatf("%0d transmit completions, %0d expected", completions, RESERVE_SEGMENTS));
  $display("event ring: %0d order records and %0d completions checked", seen.size(), completions);
endtask

// Session 0 carries the host segments, session 1 speculative and session 2 conservative orders.
// The peer holds every ACK until the orders have met the empty reserve.
task automatic test_order_reserve_full();
  mst_strat_beat b;
  int taken, host_before, bad_before;
  host_rings_setup(8, 4, 10, DMA_TX_RING | DMA_EVENT_RING);
  setup_sessions(3, 1'b1, 32'h3b00_0000, 1'b0, 64'b100);
  for (int s = 0; s < 3; s++) expect_open_records(s);
  for (int s = 1; s < 3; s++) template_must_load(s, TMPL_TWO_BLOCKS, order_template(200));
  host_timers(391, 1000, 20000, 20000, 60000);
  axil.write_ok(REG_ORDER_RESERVE, RESERVE_BLOCKS);
  drain(100);

  // fill the buffer while the ACKs wait
  peer.delay_edges = 100_000_000;
  host_before = sb.host_frames;
  for (int k = 0; k < RESERVE_SEGMENTS; k++) host_segment_submit(0, host_payload(RESERVE_LENGTH, 0));
  taken = 0;
  for (int n = 0; n < 100 && completions_seen() < RESERVE_SEGMENTS; n++) begin
    wait_edges(1000);
    event_collect();
    if (completions_seen() == taken && taken > 0) break;
    taken = completions_seen();
  end
  taken = completions_seen();
  $display("%0d of %0d host segments placed in the buffer, %0d sent, before any ACK", taken, RESERVE_SEGMENTS,
           sb.host_frames - host_before);
  if (taken < RESERVE_SEGMENTS - 1)
    tb_error($sformatf("%0d host segments placed with %0d blocks outside the reserve", taken, 2048 - RESERVE_BLOCKS));

  // six one-block orders, an aborted one that gives its block back, then one more
  sb.order_credit = RESERVE_BLOCKS;
  bad_before = sb.frames_bad;
  for (int k = 0; k < 6; k++) begin
    wait_tag_free(2'(k % 4));
    send_order(2'(k % 4), 1 + k % 2, TMPL_BIN, b);
  end
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  aborted_in_payload(2'd0, 1);
  wait_edges(200);
  if (sb.frames_bad != bad_before + 1) tb_error("the aborted order did not end its frame with an error");
  send_order(2'd1, 2, TMPL_BIN, b);
  wait_tag_free(2'd1);
  wait_edges(100);
  if (sb.order_credit != 1) tb_error($sformatf("model holds %0d blocks of credit, 1 expected", sb.order_credit));

  // one block left: a two-block order is refused and a one-block order taken
  refused_arm(2'd2, 2, TMPL_TWO_BLOCKS);
  send_order(2'd3, 1, TMPL_BIN, b);
  wait_tag_free(2'd3);
  wait_edges(100);

  // none left: refused on both sessions, and an invalid template is refused for its template first
  refused_arm(2'd0, 1, TMPL_MIN);
  refused_arm(2'd1, 2, TMPL_BIN);
  wait_tag_free(2'd2);
  b = arm(2'd2, 1, TMPL_LONG);   // not loaded in this test
  wait_tag_free(2'd2);
  if (sb.outcome_count[MST_ST_REJ_BLOCKS] != 3)
    tb_error($sformatf("%0d ARMs refused for blocks, 3 expected", sb.outcome_count[MST_ST_REJ_BLOCKS]));

  // the ACKs come back, every block returns, and more orders than the reserve holds follow
  foreach (peer.out_queue[i]) peer.out_queue[i].release_edge = edge_count + 20 + i;
  peer.delay_edges = 20;
  for (int n = 0; n < 400 && sb.host_queue[0].size() > 0; n++) wait_edges(500);
  drain(500);
  sb.order_credit = -1;
  conservative_orders(2, TMPL_BIN, 2 * RESERVE_BLOCKS);
  for (int k = 0; k < RESERVE_BLOCKS; k++) begin
    wait_tag_free(2'(k % 4));
    send_order(2'(k % 4), 1, TMPL_MIN, b);
  end
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  drain(500);
  if (sb.outcome_count[MST_ST_REJ_BLOCKS] != 3)
    tb_error($sformatf("%0d ARMs refused for blocks after the ACKs, 3 before them", sb.outcome_count[MST_ST_REJ_BLOCKS]));
  axil.write_ok(REG_ORDER_RESERVE, 32'd1024);

  wait_tx_consumed();
  host_final_check();
  for (int s = 0; s < 3; s++) check_snd_nxt(s);
  reserve_records_check();
  check_counters(3, "end of test");
endtask

// BLOCK RESERVATION ON CONSECUTIVE EDGES

// The buffer is filled as above until the orders have RESERVE_BLOCKS left, with the ACKs held.
// Five one-block orders leave three. Then four ARMs come on consecutive edges on sessions 1
// (speculative) and 2 (conservative): two blocks that fit, two blocks that no longer fit, one
// block that fits and one block that no longer fits. Each ARM is checked on the edge after the
// one before it took its blocks, so only the model's credit, not a stale count, gives the outcome.
// With no block left, ARMs on consecutive edges must give REJ_BLOCKS, and REJ_TEMPLATE and
// REJ_SESSION where those checks come first. Tags are reused as soon as their ARMs were refused. The refused ARMs must leave no order, and the opened
// ones must leave as sent.
task automatic test_reserve_same_edge();
  localparam int TMPL_ONE = 6;   // 100 payload bytes, one block
  localparam int TMPL_TWO = 7;   // 200 payload bytes, two blocks
  mst_strat_beat arms[$], b;
  longint first;
  int taken, sent_before;
  bit [3:0] codes[$];
  host_rings_setup(8, 4, 10, DMA_TX_RING | DMA_EVENT_RING);
  setup_sessions(3, 1'b1, 32'h3c00_0000, 1'b0, 64'b100);
  for (int s = 0; s < 3; s++) expect_open_records(s);
  for (int s = 1; s < 3; s++) begin
    template_must_load(s, TMPL_ONE, order_template(100));
    template_must_load(s, TMPL_TWO, order_template(200));
  end
  host_timers(391, 1000, 20000, 20000, 60000);
  axil.write_ok(REG_ORDER_RESERVE, RESERVE_BLOCKS);
  drain(100);

  // fill the buffer while the ACKs wait
  peer.delay_edges = 100_000_000;
  for (int k = 0; k < RESERVE_SEGMENTS; k++) host_segment_submit(0, host_payload(RESERVE_LENGTH, 0));
  taken = 0;
  for (int n = 0; n < 100 && completions_seen() < RESERVE_SEGMENTS; n++) begin
    wait_edges(1000);
    event_collect();
    if (completions_seen() == taken && taken > 0) break;
    taken = completions_seen();
  end
  taken = completions_seen();
  if (taken != RESERVE_SEGMENTS)
    tb_error($sformatf("%0d of %0d host segments placed with %0d blocks outside the reserve", taken, RESERVE_SEGMENTS,
                       2048 - RESERVE_BLOCKS));

  // five blocks taken by sent orders
  sb.order_credit = RESERVE_BLOCKS;
  for (int k = 0; k < 5; k++) begin
    wait_tag_free(2'(k % 4));
    b = arm(2'(k % 4), 1 + k % 2, TMPL_ONE, 0, 1'b1);
  end
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  drain(200);
  if (sb.order_credit != 3) tb_error($sformatf("model holds %0d blocks of credit, 3 expected", sb.order_credit));

  // three blocks left, six ARMs on consecutive edges, tags reused once their orders were refused
  sent_before = sb.order_frames;
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  first = edge_count + 4;
  arms.push_back(arm(2'd0, 1, TMPL_TWO, first, 1'b1));       // fits, one left
  arms.push_back(arm(2'd1, 2, TMPL_TWO, first + 1, 1'b1));   // refused
  arms.push_back(arm(2'd2, 1, TMPL_TWO, first + 2, 1'b1));   // refused
  arms.push_back(arm(2'd3, 2, TMPL_ONE, first + 3, 1'b1));   // fits, none left
  arms.push_back(arm(2'd1, 1, TMPL_ONE, first + 4, 1'b1));   // refused
  arms.push_back(arm(2'd2, 2, TMPL_ONE, first + 5, 1'b1));   // refused
  foreach (arms[k]) wait_beat(arms[k]);
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  drain(200);
  foreach (arms[k])
    if (arms[k].accepted_edge != first + k)
      tb_error($sformatf("ARM %0d accepted on edge %0d, aimed at %0d", k, arms[k].accepted_edge, first + k));
  if (sb.outcome_count[MST_ST_REJ_BLOCKS] != 4)
    tb_error($sformatf("%0d ARMs refused for blocks, 4 expected", sb.outcome_count[MST_ST_REJ_BLOCKS]));
  if (sb.order_frames != sent_before + 2)
    tb_error($sformatf("%0d orders of the burst sent, 2 expected", sb.order_frames - sent_before));
  if (sb.order_credit != 0) tb_error($sformatf("model holds %0d blocks of credit, 0 expected", sb.order_credit));

  // none left: the checks before the blocks' come first on consecutive edges
  arms = {};
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  first = edge_count + 4;
  arms.push_back(arm(2'd0, 1, TMPL_ONE, first, 1'b1));       // blocks
  arms.push_back(arm(2'd1, 0, TMPL_TWO, first + 1, 1'b1));   // template, not loaded on session 0
  arms.push_back(arm(2'd2, 9, TMPL_ONE, first + 2, 1'b1));   // session
  arms.push_back(arm(2'd3, 1, TMPL_ONE, first + 3, 1'b1));   // blocks
  arms.push_back(arm(2'd0, 2, TMPL_TWO, first + 4, 1'b1));   // blocks
  foreach (arms[k]) wait_beat(arms[k]);
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  drain(200);
  if (sb.outcome_count[MST_ST_REJ_BLOCKS] != 7)
    tb_error($sformatf("%0d ARMs refused for blocks, 7 expected", sb.outcome_count[MST_ST_REJ_BLOCKS]));
  if (sb.outcome_count[MST_ST_REJ_SESSION] != 1 || sb.outcome_count[MST_ST_REJ_TEMPLATE] != 1)
    tb_error($sformatf("%0d ARMs refused for their session and %0d for their template, 1 and 1 expected",
                       sb.outcome_count[MST_ST_REJ_SESSION], sb.outcome_count[MST_ST_REJ_TEMPLATE]));

  // the ACKs come back and every order of the test was judged
  foreach (peer.out_queue[i]) peer.out_queue[i].release_edge = edge_count + 20 + i;
  peer.delay_edges = 20;
  for (int n = 0; n < 400 && sb.host_queue[0].size() > 0; n++) wait_edges(500);
  drain(500);
  sb.order_credit = -1;
  axil.write_ok(REG_ORDER_RESERVE, 32'd1024);
  wait_tx_consumed();
  host_final_check();
  for (int s = 0; s < 3; s++) check_snd_nxt(s);
  reserve_records_check();
  check_counters(3, "end of test");
endtask

// DISPATCH
task automatic run_cover(input string name, output bit found);
  found = 1'b1;
  case (name)
    "spec_session_reset": fork test_spec_session_reset(); join
    "order_reserve_full": fork test_order_reserve_full(); join
    "reserve_same_edge":  fork test_reserve_same_edge(); join
    default:              found = 1'b0;
  endcase
endtask
