// CONSERVATIVE AND SPECULATIVE ORDERS

task automatic order_round(int sessions, int per_session, int t);
  mst_strat_beat last;
  int tag;
  tag = 0;
  for (int k = 0; k < per_session; k++)
    for (int s = 0; s < sessions; s++) begin
      wait_tag_free(2'(tag));
      send_order(2'(tag), s, t, last);
      tag = (tag + 1) % 4;
    end
  drain();
endtask

task automatic test_order_conservative();
  setup_sessions(4, 1'b0);
  order_round(4, 6, TMPL_BIN);
  order_round(4, 6, TMPL_BIN_BAL);
  order_round(4, 2, TMPL_FIX);
  if (sb.lane_count[0] == 0 || sb.lane_count[1] == 0)
    tb_error($sformatf("orders started on lane 0 %0d times and on lane 4 %0d times, both needed", sb.lane_count[0], sb.lane_count[1]));
  check_counters(4, "end of test");
endtask

task automatic test_order_spec_commit();
  setup_sessions(4, 1'b1);
  order_round(4, 6, TMPL_BIN_BAL);
  order_round(4, 4, TMPL_ASC_BAL);
  order_round(4, 4, TMPL_BIN);
  if (sb.lane_count[0] == 0 || sb.lane_count[1] == 0)
    tb_error($sformatf("orders started on lane 0 %0d times and on lane 4 %0d times, both needed", sb.lane_count[0], sb.lane_count[1]));
  check_counters(4, "end of test");
endtask

// Arm-to-start latency of the idle link, measured on one probe order
task automatic probe_start(int s, int t, output longint latency, output bit lane4);
  mst_strat_beat last, first;
  mst_wire_frame w;
  wait_tag_free(2'd0);
  drain(100);
  pcs.tx_starts.delete();
  first = arm(2'd0, s, t);
  foreach (sb.tmpl[s][t].field[i])
    if (sb.tmpl[s][t].field[i].valid) last = field(2'd0, s, i, random_value(sb.tmpl[s][t], i), 0, 1'b0);
  last = ctrl(2'd0, s, 1'b1, 1'b0);
  wait_start(w);
  wait_beat(last);
  latency = (w == null) ? 3 : w.start_edge - first.accepted_edge;
  lane4 = (w == null) ? 1'b0 : w.lane4;
  wait_tag_free(2'd0);
  drain(100);
endtask

// Abort placed at an edge counted from the predicted start word. Fields go on the edges after
// the ARM as long as they come before the abort.
task automatic aborted_order(int s, int t, int abort_offset, longint latency);
  mst_strat_beat a, b;
  longint arm_edge, abort_edge, at;
  wait_tag_free(2'd1);
  drain(100);
  arm_edge = edge_count + 3;
  abort_edge = arm_edge + latency + abort_offset;
  a = arm(2'd1, s, t, arm_edge);
  at = arm_edge + 1;
  foreach (sb.tmpl[s][t].field[i])
    if (sb.tmpl[s][t].field[i].valid && at < abort_edge) b = field(2'd1, s, i, random_value(sb.tmpl[s][t], i), at++);
  b = ctrl(2'd1, s, 1'b0, 1'b1, abort_edge);
  wait_beat(b);
  if (b.accepted_edge != abort_edge) tb_error($sformatf("abort accepted on edge %0d, aimed at %0d", b.accepted_edge, abort_edge));
  wait_tag_free(2'd1);
endtask

// With nothing in flight SND.UNA equals SND.NXT, which has no register of its own
task automatic check_snd_nxt(int s);
  bit [31:0] value;
  drain(300);
  session_snd_una(s, value);
  if (value != sb.snd_nxt[s]) tb_error($sformatf("session %0d: SND.UNA register %08h, model SND.NXT %08h", s, value, sb.snd_nxt[s]));
endtask

task automatic test_order_spec_abort();
  longint latency;
  bit lane4;
  mst_strat_beat last;
  int points[5];
  setup_sessions(1, 1'b1, 32'h2000_0000, 1'b0);
  probe_start(0, TMPL_BIN_BAL, latency, lane4);

  // before the start, on the start edge, in the header, in the payload, on the decision edge
  points = '{-2, 0, 3, 9, commit_deadline(sb.cfg[0], sb.tmpl[0][TMPL_BIN_BAL].length(), lane4)};
  foreach (points[i]) begin
    aborted_order(0, TMPL_BIN_BAL, points[i], latency);
    check_snd_nxt(0);
    send_order(2'd2, 0, TMPL_BIN_BAL, last);
    wait_tag_free(2'd2);
    check_snd_nxt(0);
  end
  if (sb.frames_bad < 4) tb_error($sformatf("%0d frames ended with an error, 4 expected", sb.frames_bad));
  check_counters(1, "end of test");
endtask

task automatic test_abort_commit_same_beat();
  longint latency;
  bit lane4;
  mst_strat_beat a, b;
  setup_sessions(2, 1'b1, 32'h3000_0000, 1'b0, 64'b10);
  probe_start(0, TMPL_BIN_BAL, latency, lane4);

  // speculative frame on the wire
  a = arm(2'd1, 0, TMPL_BIN_BAL);
  foreach (sb.tmpl[0][TMPL_BIN_BAL].field[i]) b = field(2'd1, 0, i, random_value(sb.tmpl[0][TMPL_BIN_BAL], i));
  b = ctrl(2'd1, 0, 1'b1, 1'b1, 0);
  wait_tag_free(2'd1);
  check_snd_nxt(0);

  // conservative order before its start
  a = arm(2'd2, 1, TMPL_BIN);
  foreach (sb.tmpl[1][TMPL_BIN].field[i]) b = field(2'd2, 1, i, random_value(sb.tmpl[1][TMPL_BIN], i));
  b = ctrl(2'd2, 1, 1'b1, 1'b1);
  wait_tag_free(2'd2);
  check_snd_nxt(1);

  // out-of-range field with commit on the same beat, binary then ASCII
  a = arm(2'd3, 1, TMPL_MIN);
  b = field(2'd3, 1, 0, sb.tmpl[1][TMPL_MIN].field[0].limit + 1, 0, 1'b1);
  wait_tag_free(2'd3);
  a = arm(2'd0, 0, TMPL_ASC_BAL);
  b = field(2'd0, 0, 0, -(sb.tmpl[0][TMPL_ASC_BAL].field[0].limit + 1), 0, 1'b1);
  wait_tag_free(2'd0);
  check_snd_nxt(0);
  check_snd_nxt(1);
  if (sb.outcome_count[MST_ST_ABORTED] != 2 || sb.outcome_count[MST_ST_RANGE] != 2)
    tb_error($sformatf("%0d aborted and %0d range statuses, 2 and 2 expected", sb.outcome_count[MST_ST_ABORTED],
           sb.outcome_count[MST_ST_RANGE]));
  check_counters(2, "end of test");
endtask

// LATE FIELD DEADLINES

// One order whose field 'index' is accepted 'slip' edges after its deadline (0 is on it).
// The other fields go on the edges right after the ARM, so the target's deadline must be later.
// The MAC plans the start lane at the end of the previous frame, and the plan is not visible, so a
// case that started elsewhere than aimed returns with hit low and is tried again, first on the other
// lane than the one it saw and then on the same.
// A late field whose deadline falls before the start decision ends the order there with no frame.
// Such a case hits when the aimed start predicts it and the model ends the order on the edge before
// the aimed start word.
task automatic deadline_order(int s, int t, int index, int slip, int attempt, inout longint latency,
                              inout bit lane4, output bit hit, input bit commit = 1'b1, input bit abort = 1'b0);
  mst_template tp;
  mst_strat_beat a, b, target;
  mst_order o;
  longint arm_edge, start_edge, deadline;
  mst_wire_frame w;
  int k;
  bit unsent;
  tp = sb.tmpl[s][t];
  wait_tag_free(2'd1);
  drain(100);
  pcs.tx_starts.delete();
  arm_edge = edge_count + 3;
  start_edge = arm_edge + latency;
  deadline = start_edge + field_deadline(sb.cfg[s], tp, index, lane4);
  a = arm(2'd1, s, t, arm_edge);
  k = 0;
  foreach (tp.field[i])
    if (tp.field[i].valid && i != index) b = field(2'd1, s, i, random_value(tp, i), arm_edge + 1 + k++);
  if (deadline + slip <= arm_edge + k) tb_error($sformatf("deadline edge %0d leaves no room for the other fields", deadline));
  target = field(2'd1, s, index, random_value(tp, index), deadline + slip, commit, abort);
  wait_beat(target);
  o = sb.open_order[1];
  unsent = slip > 0 && deadline + 1 < start_edge;

  // first start word, or the order's end without one
  w = null;
  for (int n = 0; n < 2000 && w == null && sb.open_order[1] == o; n++) begin
    if (pcs.tx_starts.size() > 0) w = pcs.tx_starts.pop_front();
    else @(negedge clk);
  end
  if (w == null && sb.open_order[1] == o) tb_error("no frame started and no status within 2000 edges");
  if (target.accepted_edge != deadline + slip)
    tb_error($sformatf("field accepted on edge %0d, aimed at %0d", target.accepted_edge, deadline + slip));
  wait_tag_free(2'd1);
  if (w == null && pcs.tx_starts.size() > 0) w = pcs.tx_starts.pop_front();

  if (w != null) begin
    hit = !unsent && w.start_edge == start_edge && w.lane4 == lane4;
    if (!hit) begin
      $display("deadline case started on edge %0d lane4 %0b, aimed at %0d %0b", w.start_edge, w.lane4, start_edge, lane4);
      latency = w.start_edge - a.accepted_edge;
      lane4 = w.lane4 ^ !attempt[0];
    end
  end else begin
    hit = unsent && o != null && o.planned_start == start_edge;
    if (!hit) begin
      $display("deadline case ended without a frame, aimed at %0d lane4 %0b", start_edge, lane4);
      lane4 = !lane4;
    end
  end
endtask

task automatic test_field_deadline();
  longint latency;
  bit lane4;
  int cases[4][2] = '{'{TMPL_BIN, 2}, '{TMPL_BIN_BAL, 3}, '{TMPL_ASC_BAL, 0}, '{TMPL_FIX_ONE, 1}};

  // session 1 carries the VLAN tag, which moves every position by four bytes
  setup_sessions(2, 1'b1, 32'h4000_0000);
  foreach (cases[c])
    for (int s = 0; s < 2; s++) begin
      probe_start(s, cases[c][0], latency, lane4);
      for (int slip = 0; slip < 2; slip++) begin
        bit hit;
        hit = 1'b0;
        for (int attempt = 0; attempt < 4 && !hit; attempt++)
          deadline_order(s, cases[c][0], cases[c][1], slip, attempt, latency, lane4, hit);
        if (!hit) tb_error($sformatf("deadline case of template %0d, session %0d, slip %0d never started as aimed",
                                     cases[c][0], s, slip));
      end
    end
  if (sb.outcome_count[MST_ST_LATE_MISS] < 8) tb_error($sformatf("%0d late-field misses, 8 or more expected", sb.outcome_count[MST_ST_LATE_MISS]));
  check_counters(2, "end of test");
endtask

// The late field on its deadline edge and one edge after it carries the abort, alone or with the
// commit. The abort ends the order ABORTED on that edge in all four cases, ahead of the deadline
// miss that the late field would cause, and the frame on the wire is error-terminated.
task automatic test_field_deadline_abort();
  longint latency;
  bit lane4;
  int cases[3][2] = '{'{TMPL_BIN, 2}, '{TMPL_BIN_BAL, 3}, '{TMPL_ASC_BAL, 0}};
  int aborted_before, bad_before, runs;
  setup_sessions(2, 1'b1, 32'h4400_0000);
  runs = 0;
  foreach (cases[c])
    for (int s = 0; s < 2; s++) begin
      probe_start(s, cases[c][0], latency, lane4);
      for (int commit = 0; commit < 2; commit++)
        for (int slip = 0; slip < 2; slip++) begin
          bit hit;
          aborted_before = sb.outcome_count[MST_ST_ABORTED];
          bad_before = sb.frames_bad;
          hit = 1'b0;
          for (int attempt = 0; attempt < 4 && !hit; attempt++)
            deadline_order(s, cases[c][0], cases[c][1], slip, attempt, latency, lane4, hit, commit[0], 1'b1);
          drain(100);
          runs++;
          if (!hit)
            tb_error($sformatf("abort case of template %0d, session %0d, commit %0d, slip %0d never started as aimed",
                               cases[c][0], s, commit, slip));
          if (sb.outcome_count[MST_ST_ABORTED] == aborted_before)
            tb_error($sformatf("template %0d, session %0d, commit %0d, slip %0d: no order ended ABORTED", cases[c][0], s,
                               commit, slip));
          if (sb.frames_bad == bad_before)
            tb_error($sformatf("template %0d, session %0d, commit %0d, slip %0d: no frame was error-terminated",
                               cases[c][0], s, commit, slip));
          check_snd_nxt(s);
        end
    end
  if (sb.outcome_count[MST_ST_LATE_MISS] != 0 || sb.outcome_count[MST_ST_ABORTED] < runs)
    tb_error($sformatf("%0d late-field misses and %0d aborts in %0d cases, the aborts must win every case",
                       sb.outcome_count[MST_ST_LATE_MISS], sb.outcome_count[MST_ST_ABORTED], runs));
  if (sb.outcome_count[MST_ST_PROTOCOL] != 0)
    tb_error($sformatf("%0d PROTOCOL statuses, a late field that carries the abort must end its order",
                       sb.outcome_count[MST_ST_PROTOCOL]));
  check_counters(2, "end of test");
endtask

// CHECKSUM OF 0xFFFF

task automatic test_csum_ffff();
  mst_strat_beat a, b;
  mst_template tp;
  mst_order o;
  tcp_fields_t h;
  bytes_t f;
  parsed_t p;
  bit [15:0] rest;
  int sent_before;
  setup_sessions(1, 1'b0, 32'h5000_0000, 1'b0);
  tp = sb.tmpl[0][TMPL_MIN];

  // first order shows the header that the next one will carry
  send_order(2'd0, 0, TMPL_MIN, b);
  wait_tag_free(2'd0);
  drain(100);

  // field value that brings the whole TCP sum to 0xFFFF
  o = new();
  o.present[0] = 1'b1;
  o.value[0] = 64'd0;
  o.seq = sb.snd_nxt[0];
  h = sb.last_header[0];
  f = order_frame(sb.cfg[0], tp, o, h);
  p = parse_frame(f);
  rest = ~tcp_checksum(f, p.ip_start, p.tcp_start, f.size() - p.tcp_start);
  sent_before = sb.order_frames;
  a = arm(2'd1, 0, TMPL_MIN);
  b = field(2'd1, 0, 0, {48'd0, ~rest}, 0, 1'b1);
  o.value[0] = {48'd0, ~rest};
  f = order_frame(sb.cfg[0], tp, o, h);
  if ({f[tcp_checksum_position(sb.cfg[0])], f[tcp_checksum_position(sb.cfg[0])+1]} != 16'h0000)
    tb_error($sformatf("model frame does not carry a checksum of 0x0000"));
  wait_tag_free(2'd1);
  drain(100);
  if (sb.order_frames != sent_before + 1) tb_error($sformatf("order with a 0xFFFF sum did not leave"));
  check_counters(1, "end of test");
endtask

// DISPATCH
task automatic run_orders(input string name, output bit found);
  found = 1'b1;
  case (name)
    "order_conservative":     fork test_order_conservative(); join
    "order_spec_commit":      fork test_order_spec_commit(); join
    "order_spec_abort":       fork test_order_spec_abort(); join
    "abort_commit_same_beat": fork test_abort_commit_same_beat(); join
    "field_deadline":         fork test_field_deadline(); join
    "field_deadline_abort":   fork test_field_deadline_abort(); join
    "csum_ffff":              fork test_csum_ffff(); join
    default:                  found = 1'b0;
  endcase
endtask
