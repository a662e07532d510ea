// LONG ORDER STREAM UNDER THE THROTTLE

localparam int STREAM_SESSIONS = 4;
localparam int STREAM_TICK     = 64;
localparam int STREAM_TEMPLATE = 7;   // 20-byte payload without late fields

typedef struct {
  longint   at;
  bit [1:0] tag;
  int       session;
  bit       commit;
  bit       abort;
} stream_ctrl_t;

stream_ctrl_t stream_ctrls[$];      // CTRL beats still to be driven, in edge order
bit           stream_tag_held[4];   // a CTRL beat of the tag is still to come
mst_strat_beat stream_arm_beats[$];
bit           stream_running;
int           stream_token_reads;
int           stream_counter_reads;

function automatic void stream_ctrl_add(stream_ctrl_t c);
  int i;
  i = stream_ctrls.size();
  while (i > 0 && stream_ctrls[i-1].at > c.at) i--;
  stream_ctrls.insert(i, c);
  stream_tag_held[c.tag] = 1'b1;
endfunction

function automatic int stream_free_tag();
  for (int t = 0; t < 4; t++) if (!stream_tag_held[t] && tag_free(2'(t))) return t;
  return -1;
endfunction

function automatic bit stream_is_refill(int s, longint e);
  foreach (sb.thr.early.refill_edges[s][i]) if (sb.thr.early.refill_edges[s][i] == e) return 1'b1;
  return 1'b0;
endfunction

function automatic int stream_refills(int s, longint from, longint upto);
  int n;
  n = 0;
  foreach (sb.thr.early.refill_edges[s][i])
    if (sb.thr.early.refill_edges[s][i] > from && sb.thr.early.refill_edges[s][i] <= upto) n++;
  return n;
endfunction

// THR_TOKENS and counter 5 of random sessions while the stream runs, judged by the model over the
// edges of each access
task automatic stream_register_reads();
  while (stream_running) begin
    int s, tokens;
    longint count;
    wait_edges($urandom_range(200, 900));
    if (!stream_running) break;
    s = $urandom_range(STREAM_SESSIONS - 1);
    thr_read_tokens(s, tokens, "THR_TOKENS in the stream");
    stream_token_reads++;
    if ($urandom_range(2) == 0) begin
      thr_read_counter(s, count, "counter 5 in the stream");
      stream_counter_reads++;
    end
  end
endtask

// One ARM every 32 x THR_PERIOD edges on average, twice the refill rate, on sessions of different
// bursts and periods. Most ARMs carry their commit. Some carry an abort, some are aborted by a CTRL
// beat a few edges later, which returns the token, and some get their commit 60 to 250 edges
// later, so a conservative order keeps its token across refills and a speculative one misses its
// deadline and returns it.
task automatic test_throttle_stream();
  int burst[STREAM_SESSIONS] = '{1, 4, 12, 2};
  int period[STREAM_SESSIONS] = '{1, 2, 1, 3};
  bit host[STREAM_SESSIONS] = '{1'b0, 1'b0, 1'b0, 1'b1};
  longint due[STREAM_SESSIONS];
  int arms[STREAM_SESSIONS], kinds[4], predicted[STREAM_SESSIONS];
  int total, issued, tokens, observed_sent, observed_throttled, refills, on_visit_refused, after_visit_taken;
  longint from, upto, count;
  real ratio;
  if (!$value$plusargs("ARMS=%d", total)) total = 4000;
  timeout_edges = 200000 + longint'(total) * 40;

  throttle_on();
  setup_sessions(STREAM_SESSIONS, 1'b1, 32'h7000_0000, 1'b1, 64'b1010);
  for (int s = 0; s < STREAM_SESSIONS; s++) template_must_load(s, STREAM_TEMPLATE, order_template(20));
  thr_tick_write(STREAM_TICK);
  for (int s = 0; s < STREAM_SESSIONS; s++) thr_setup(s, burst[s], period[s], host[s]);
  drain(100);

  from = edge_count;
  foreach (due[s]) begin
    due[s] = from + $urandom_range(1, STREAM_TICK * period[s]);
    arms[s] = 0;
  end
  foreach (kinds[k]) kinds[k] = 0;
  stream_running = 1'b1;
  fork
    stream_register_reads();
  join_none

  // one beat per edge at most, the CTRL beats of open orders first
  issued = 0;
  while (issued < total || stream_ctrls.size() > 0) begin
    mst_strat_beat b;
    int s, tag, kind;
    longint at;
    @(negedge clk);
    at = edge_count + 2;
    if (stream_ctrls.size() > 0 && stream_ctrls[0].at <= at) begin
      stream_ctrl_t c;
      c = stream_ctrls.pop_front();
      b = ctrl(c.tag, c.session, c.commit, c.abort, at);
      stream_tag_held[c.tag] = 1'b0;
      foreach (stream_ctrls[i]) if (stream_ctrls[i].tag == c.tag) stream_tag_held[c.tag] = 1'b1;
      continue;
    end
    if (issued >= total) continue;
    s = -1;
    foreach (due[k]) if (due[k] <= at && (s < 0 || due[k] < due[s])) s = k;
    if (s < 0) continue;
    tag = stream_free_tag();
    if (tag < 0) continue;

    // 0 commit on the ARM, 1 abort on the ARM, 2 abort 1 to 16 edges later, 3 commit 60 to 250
    // edges later, which a speculative order misses
    kind = $urandom_range(99);
    kind = (kind < 81) ? 0 : (kind < 88) ? 1 : (kind < 97) ? 2 : 3;
    b = beat(MST_OP_ARM, 2'(tag), s, STREAM_TEMPLATE, 0, 64'd0, kind == 0, kind == 1, at);
    if (kind >= 2) begin
      stream_ctrl_t c;
      c.tag = 2'(tag);
      c.session = s;
      c.commit = kind == 3;
      c.abort = kind == 2;
      c.at = at + ((kind == 2) ? $urandom_range(1, 16) : $urandom_range(60, 250));
      stream_ctrl_add(c);
    end
    stream_arm_beats.push_back(b);
    kinds[kind]++;
    arms[s]++;
    issued++;
    due[s] += $urandom_range(1, STREAM_TICK * period[s] - 1);
  end
  for (int t = 0; t < 4; t++) wait_tag_idle(2'(t), 20000);
  upto = edge_count;
  stream_running = 1'b0;
  thr_settle();

  // every bucket frozen, then read against the model
  for (int s = 0; s < STREAM_SESSIONS; s++) thr_write_ok(s, THR_REG_EN, 0);
  drain(100);
  throttle_advance(edge_count - 1);
  for (int s = 0; s < STREAM_SESSIONS; s++) begin
    if (!sb.thr.tokens_determined(s, edge_count - 1))
      tb_error($sformatf("session %0d: the model leaves the final free count open", s));
    thr_read_tokens(s, tokens, "THR_TOKENS at the end");
    if (tokens != sb.thr.tokens(s, edge_count - 1))
      tb_error($sformatf("session %0d: THR_TOKENS %0d at the end, model %0d", s, tokens, sb.thr.tokens(s, edge_count - 1)));
    thr_read_counter(s, count, "counter 5 at the end");
    if (INSTR_EN != 0 && count != sb.session_outcomes[s][MST_ST_REJ_THROTTLED])
      tb_error($sformatf("session %0d: counter 5 reads %0d at the end, %0d ARMs were refused", s, count,
                         sb.session_outcomes[s][MST_ST_REJ_THROTTLED]));
  end

  // Counts per session against the model. The model's state follows the engine's status after a
  // mismatch, so its refusals are counted from its own outcome of each ARM.
  foreach (predicted[s]) predicted[s] = 0;
  foreach (stream_arm_beats[i]) if (sb.thr.result(stream_arm_beats[i].arm_serial) == THR_THROTTLED) predicted[stream_arm_beats[i].session]++;
  for (int s = 0; s < STREAM_SESSIONS; s++) begin
    observed_sent = sb.session_outcomes[s][MST_ST_SENT];
    observed_throttled = sb.session_outcomes[s][MST_ST_REJ_THROTTLED];
    refills = stream_refills(s, from, upto);
    ratio = (refills > 0) ? real'(arms[s]) / refills : 0.0;
    $display("stream: session %0d burst %0d period %0d: %0d ARMs against %0d refills (%0.2f), SENT %0d (model %0d), REJ_THROTTLED %0d (model %0d), %0d returned, %0d refills lost",
             s, burst[s], period[s], arms[s], refills, ratio, observed_sent, sb.thr.early.spent[s], observed_throttled,
             predicted[s], sb.thr.early.returned[s], sb.thr.early.lost[s]);
    if (observed_sent != sb.thr.early.spent[s] || observed_sent != sb.thr.late.spent[s])
      tb_error($sformatf("session %0d: %0d orders SENT, the model spent %0d and %0d tokens", s, observed_sent,
                         sb.thr.early.spent[s], sb.thr.late.spent[s]));
    if (observed_throttled != predicted[s])
      tb_error($sformatf("session %0d: %0d ARMs REJ_THROTTLED, model %0d", s, observed_throttled, predicted[s]));
    if (ratio < 1.8) tb_error($sformatf("session %0d: ARMs came at %0.2f times the refill rate, the stream needs 2", s, ratio));
    if (observed_throttled == 0 || observed_sent == 0 || sb.thr.early.returned[s] == 0)
      tb_error($sformatf("session %0d: the stream never throttled, sent or returned a token", s));
  end

  // ARMs checked on a refill visit while the free count was 0, and on the edge after it
  on_visit_refused = 0;
  after_visit_taken = 0;
  foreach (stream_arm_beats[i]) begin
    mst_strat_beat a;
    thr_result_t r;
    longint check;
    a = stream_arm_beats[i];
    r = sb.thr.result(a.arm_serial);
    check = a.accepted_edge + 1;
    if (r == THR_THROTTLED && stream_is_refill(a.session, check)) on_visit_refused++;
    if (r == THR_PASS && stream_is_refill(a.session, check - 1) && sb.thr.early.tokens_at(a.session, check - 2) == 0)
      after_visit_taken++;
  end
  $display("stream: %0d ARMs (%0d with the commit, %0d with an abort, %0d aborted later, %0d committed late) in %0d edges, %0d refused on a refill visit, %0d taking the token of the visit before, %0d THR_TOKENS and %0d counter reads",
           issued, kinds[0], kinds[1], kinds[2], kinds[3], upto - from, on_visit_refused, after_visit_taken,
           stream_token_reads, stream_counter_reads);
  if (on_visit_refused == 0 || after_visit_taken == 0) tb_error("no ARM was checked on a refill visit or on the edge after it");
  if (sb.thr.undetermined != 0) tb_error($sformatf("%0d ARMs left undetermined by the model", sb.thr.undetermined));
  if (sb.thr.early.notes.size() != 0) tb_error("the stream met a case that the specification does not decide");
  check_counters(STREAM_SESSIONS, "end of stream");
endtask

// RATE TARGETS WITH THE THROTTLE ON
// A burst of 1,023 and a refill every tick keep a token free for every order, so the throttle
// must add nothing to the latency and the rate.

function automatic bit rate_throttled();
  int on;
  return $value$plusargs("THROTTLE=%d", on) && on != 0;
endfunction

task automatic rate_throttle_on(int sessions);
  throttle_on();
  thr_tick_write(STREAM_TICK);
  for (int s = 0; s < sessions; s++) thr_setup(s, 1023, 1);
  drain(100);
endtask

// Every ARM went through the token check and took a token, none was refused, and the free count
// and counter 5 read back as the model has them
task automatic rate_throttle_check(int sessions);
  int tokens;
  longint count;
  thr_settle();
  for (int s = 0; s < sessions; s++) begin
    int armed;
    armed = sb.instr.counters[s][CNT_ARMS];
    $display("throttle: session %0d, %0d ARMs checked, %0d tokens taken, %0d refused, %0d refills", s,
             sb.thr.early.checked[s], sb.thr.early.taken[s], sb.thr.early.throttled[s], sb.thr.early.refills[s]);
    if (sb.thr.early.checked[s] == 0 || sb.thr.early.checked[s] != sb.thr.early.taken[s])
      tb_error($sformatf("session %0d: %0d ARMs checked and %0d tokens taken", s, sb.thr.early.checked[s], sb.thr.early.taken[s]));
    if (INSTR_EN != 0 && sb.thr.early.checked[s] != armed)
      tb_error($sformatf("session %0d: %0d ARMs counted, %0d checked by the throttle", s, armed, sb.thr.early.checked[s]));
    if (sb.session_outcomes[s][MST_ST_REJ_THROTTLED] != 0 || sb.thr.early.throttled[s] != 0)
      tb_error($sformatf("session %0d: %0d ARMs REJ_THROTTLED with a token always free", s,
                         sb.session_outcomes[s][MST_ST_REJ_THROTTLED]));
    thr_read_tokens(s, tokens, "THR_TOKENS after the rate run");
    thr_read_counter(s, count, "counter 5 after the rate run");
  end
  if (sb.thr.undetermined != 0) tb_error($sformatf("%0d ARMs left undetermined by the model", sb.thr.undetermined));
  if (sb.thr.early.notes.size() != 0) tb_error("the run met a case that the specification does not decide");
endtask

// DISPATCH
task automatic run_throttle_stream(input string name, output bit found);
  found = 1'b1;
  case (name)
    "throttle_stream": fork test_throttle_stream(); join
    default:           found = 1'b0;
  endcase
endtask
