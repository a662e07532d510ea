// RETRANSMISSION

// Counted on the wire, because the peer takes the copy of a segment that it dropped as new data
function automatic int total_retransmissions();
  return sb.retransmits;
endfunction

task automatic wait_retransmissions(int count, int timeout);
  repeat (timeout) begin
    if (total_retransmissions() >= count) return;
    @(negedge clk);
  end
  tb_error($sformatf("%0d retransmissions after %0d edges, %0d expected", total_retransmissions(), timeout, count));
endtask

task automatic conservative_orders(int s, int t, int count);
  mst_strat_beat last;
  for (int k = 0; k < count; k++) begin
    wait_tag_free(2'(k % 4));
    send_order(2'(k % 4), s, t, last);
  end
endtask

// The fourth order spans SEQ 2^32 and is lost once, so its RTO copy crosses the wrap.
task automatic test_seq_wrap_retx();
  bit [31:0] iss;
  iss = 32'hffff_ff00;
  setup_sessions(0, 1'b0);
  session_setup(0, 1'b0, 1'b1, 1'b0);
  for (int t = 0; t <= TMPL_MIN; t++) template_must_load(0, t, standard_template(t));
  session_open(0, iss);
  peer.drop_in_seq.push_back(iss + 1 + 3 * 64);
  conservative_orders(0, TMPL_BIN, 6);
  wait_retransmissions(1, 200000);
  drain(500);
  if (sb.snd_nxt[0] != iss + 1 + 6 * 64) tb_error($sformatf("SND.NXT %08h, %08h expected after the wrap", sb.snd_nxt[0], iss + 1 + 6 * 64));
endtask

task automatic test_rto_resend();
  longint sent_edge;
  setup_sessions(1, 1'b0, 32'h6000_0000, 1'b0);
  peer.drop_in_count = 1;
  sent_edge = edge_count;
  conservative_orders(0, TMPL_BIN, 1);
  wait_retransmissions(1, 200000);
  $display("measured: dropped order resent %0d edges after its arm", edge_count - sent_edge);
endtask

// The retransmitted copy must come from the buffer, not the reloaded template.
task automatic test_retx_reloaded_template();
  mst_template fresh;
  setup_sessions(1, 1'b0, 32'h6100_0000, 1'b0);
  peer.drop_in_count = 1;
  conservative_orders(0, TMPL_BIN, 1);
  wait_tag_free(2'd0);
  fresh = standard_template(TMPL_BIN);
  foreach (fresh.payload[i]) fresh.payload[i] = 8'h7a - 8'(i % 26);
  template_must_load(0, TMPL_BIN, fresh);
  wait_retransmissions(1, 200000);
  conservative_orders(0, TMPL_BIN, 1);
  drain(500);
endtask

// The second of six orders is lost, the next three bring three duplicate ACKs.
task automatic test_dupack3();
  longint first_edge;
  setup_sessions(1, 1'b0, 32'h6200_0000, 1'b0);
  host_timers(391, 1000, 60000, 60000, 60000);
  peer.drop_in_seq.push_back(32'h6200_0001 + 64);
  first_edge = edge_count;
  conservative_orders(0, TMPL_BIN, 6);
  wait_retransmissions(1, 20000);
  $display("measured: fast retransmit %0d edges after the first arm", edge_count - first_edge);
endtask

// WINDOW

task automatic test_zero_window();
  mst_strat_beat last;
  int sent;
  setup_sessions(1, 1'b0, 32'h7000_0000, 1'b0);
  peer.set_window(0, 16'd0, edge_count);
  wait_edges(200);
  sb.window_blocked[0] = 1'b1;
  sent = sb.order_frames;
  send_order(2'd0, 0, TMPL_BIN, last);
  wait_edges(3000);
  if (sb.order_frames != sent) tb_error($sformatf("order left into a zero window"));
  sb.window_blocked[0] = 1'b0;
  peer.set_window(0, 16'hffff, edge_count);
  wait_tag_free(2'd0);
  if (sb.order_frames != sent + 1) tb_error($sformatf("order did not leave after the window opened"));
endtask

// Probes into a zero window follow the persist rule: the first comes RTO_INIT ticks after the order
// is blocked, and after the k-th probe (counted from 1) the next comes min(RTO_INIT << k, RTO_MAX)
// ticks later, each acted on within its tick plus one session scan. Then the window update is lost
// and a probe recovers it.
task automatic test_persist_probe();
  localparam int BASE = 4;
  localparam int CEILING = 40;
  localparam int PROBES = 7;
  mst_strat_beat last;
  longint probe_edges[$];
  longint blocked_edge;
  int sent;
  setup_sessions(1, 1'b0, 32'h7100_0000, 1'b0);
  host_timers(391, 1000, BASE, 1, CEILING);
  sb.keep_frames = 1'b1;
  peer.set_window(0, 16'd0, edge_count);
  wait_edges(200);
  sb.window_blocked[0] = 1'b1;
  sent = sb.order_frames;
  peer.conn[0].probe_edges.delete();
  send_order(2'd0, 0, TMPL_BIN, last);
  wait_beat(last);
  blocked_edge = last.accepted_edge;
  repeat (200000) begin
    if (peer.conn[0].probes >= PROBES) break;
    @(negedge clk);
  end
  wait_edges(50);
  probe_times(0, probe_edges);
  if (probe_edges.size() < PROBES) tb_error($sformatf("%0d window probes seen, %0d expected", probe_edges.size(), PROBES));
  else begin
    longint gap, low, high;
    gap = probe_edges[0] - blocked_edge;
    if (gap < (persist_interval(BASE, 1, CEILING) - 1) * 391 || gap > (persist_interval(BASE, 1, CEILING) + 1) * 391 + 120)
      tb_error($sformatf("first probe %0d edges after the commit, %0d ticks expected", gap, persist_interval(BASE, 1, CEILING)));
    for (int k = 0; k + 1 < PROBES; k++) begin
      gap = probe_edges[k+1] - probe_edges[k];
      low = longint'(persist_interval(BASE, k + 2, CEILING)) * 391 - 120;
      high = longint'(persist_interval(BASE, k + 2, CEILING)) * 391 + 120;
      $display("measured: probe %0d follows probe %0d by %0d edges, model %0d ticks", k + 2, k + 1, gap,
               persist_interval(BASE, k + 2, CEILING));
      if (gap < low || gap > high)
        tb_error($sformatf("probe %0d follows probe %0d by %0d edges, model %0d to %0d", k + 2, k + 1, gap, low, high));
    end
  end

  peer.drop_window_updates = 1'b1;
  peer.set_window(0, 16'hffff, edge_count);
  peer.drop_window_updates = 1'b0;
  sb.window_blocked[0] = 1'b0;
  wait_tag_free(2'd0, 200000);
  if (sb.order_frames != sent + 1) tb_error($sformatf("order did not leave after the probe"));
endtask

// The peer answers the first probe with the same short window, which stops the persist timer
// while the order still waits. The order must be reported again, so the timer restarts with no
// backoff and a second probe follows the answer by RTO_INIT ticks. The window update that opens
// the window is lost, so only that probe's answer lets the order leave. The peer scales its
// window by 2^7, so a field of 1 gives 128 bytes against a template of 200.
task automatic test_persist_short_window();
  localparam int TICK = 100;
  localparam int BASE = 10;
  localparam int TMPL_BARE = 6;
  mst_strat_beat last;
  longint gap;
  int sent;
  setup_sessions(1, 1'b0, 32'h7300_0000, 1'b0);
  host_timers(TICK, 1000, BASE, 5, 40);
  template_must_load(0, TMPL_BARE, order_template(200));
  peer.set_window(0, 16'd1, edge_count);
  wait_edges(200);
  sb.window_blocked[0] = 1'b1;
  sent = sb.order_frames;
  peer.conn[0].probe_edges.delete();
  send_order(2'd0, 0, TMPL_BARE, last);
  wait_beat(last);
  repeat (4 * BASE * TICK) begin
    if (peer.conn[0].probe_edges.size() > 0) break;
    @(negedge clk);
  end
  if (peer.conn[0].probe_edges.size() == 0) tb_error("no window probe into the short window");

  peer.drop_window_updates = 1'b1;
  peer.set_window(0, 16'hffff, edge_count);
  peer.drop_window_updates = 1'b0;
  sb.window_blocked[0] = 1'b0;
  repeat (12000) begin
    if (sb.order_frames != sent) break;
    @(negedge clk);
  end
  if (peer.conn[0].probe_edges.size() < 2) begin
    tb_error($sformatf("%0d window probes in all, the persist timer did not restart", peer.conn[0].probe_edges.size()));
  end else begin
    gap = peer.conn[0].probe_edges[1] - peer.conn[0].probe_edges[0];
    $display("measured: second probe %0d edges after the first, model %0d ticks", gap, BASE);
    if (gap < (BASE - 1) * TICK || gap > (BASE + 1) * TICK + 120)
      tb_error($sformatf("second probe %0d edges after the first, %0d ticks expected", gap, BASE));
  end
  wait_tag_free(2'd0, 2000);
  if (sb.order_frames != sent + 1) tb_error($sformatf("order did not leave after the second probe"));
endtask

// Start edges of the window probes of session s: no payload, SEQ one below SND.UNA
function automatic void probe_times(int s, ref longint edges[$]);
  edges.delete();
  foreach (sb.kept[i]) begin
    parsed_t p;
    if (sb.kept[i].status != FRAME_GOOD) continue;
    p = parse_frame(sb.kept[i].without_fcs());
    if (p.ok && sb.session_of(p) == s && p.payload_len == 0 && p.h.seq == sb.snd_nxt[s] - 1) edges.push_back(sb.kept[i].start_edge);
  end
endfunction

// Session 1 is blocked by its window while session 0 carries a steady order stream.
task automatic test_blocked_arms_stream();
  mst_strat_beat last, blocked;
  int rejected_before;
  setup_sessions(2, 1'b1, 32'h7200_0000, 1'b0, 64'b10);
  peer.set_window(1, 16'd0, edge_count);
  wait_edges(200);
  sb.window_blocked[1] = 1'b1;
  send_order(2'd3, 1, TMPL_BIN, blocked);
  wait_beat(blocked);
  rejected_before = sb.outcome_count[MST_ST_REJ_WAITING];
  for (int k = 0; k < 60; k++) begin
    wait_tag_free(2'(k % 2));
    send_order(2'(k % 2), 0, TMPL_MIN, last);
    if (k % 3 == 0) begin
      wait_tag_free(2'd2);
      last = arm(2'd2, 1, TMPL_BIN);
    end
  end
  drain();
  if (sb.outcome_count[MST_ST_REJ_WAITING] - rejected_before != 20)
    tb_error($sformatf("%0d arms refused with the waiting code, 20 expected", sb.outcome_count[MST_ST_REJ_WAITING] - rejected_before));
  sb.window_blocked[1] = 1'b0;
  peer.set_window(1, 16'hffff, edge_count);
  wait_tag_free(2'd3);
endtask

// STATUS FIFO AND CLOSE

// Four open orders end by a host abort of their session while rejected arms keep coming.
task automatic test_status_fifo();
  mst_strat_beat b;
  longint abort_edge;
  setup_sessions(1, 1'b0, 32'h7300_0000, 1'b0);
  for (int tag = 0; tag < 4; tag++) b = arm(2'(tag), 0, TMPL_BIN);
  wait_beat(b);
  abort_edge = edge_count;
  fork
    session_command(0, MST_CMD_ABORT, 32'd0, 1'b0);
    for (int k = 0; k < 24; k++) b = arm(2'(k % 4), 9, TMPL_BIN, abort_edge + 20 + k);
  join
  sb.session_reset(0, edge_count);
  wait_status_count(28, 4000);
  if (sb.outcome_count[MST_ST_SESS_RESET] != 4) tb_error($sformatf("%0d session-reset statuses, 4 expected", sb.outcome_count[MST_ST_SESS_RESET]));
endtask

task automatic test_fin_after_orders();
  mst_strat_beat last;
  setup_sessions(1, 1'b0, 32'h7400_0000, 1'b0);
  peer.set_window(0, 16'd0, edge_count);
  wait_edges(200);
  sb.window_blocked[0] = 1'b1;
  send_order(2'd0, 0, TMPL_BIN, last);
  wait_beat(last);
  session_command(0, MST_CMD_CLOSE, 32'd0, 1'b0);
  sb.sendable[0] = 1'b0;
  wait_edges(500);
  if (peer.conn[0].fins != 0) tb_error($sformatf("FIN sent before a committed order"));
  sb.window_blocked[0] = 1'b0;
  peer.set_window(0, 16'hffff, edge_count);
  wait_tag_free(2'd0);
  drain(1000);
  if (peer.conn[0].fins != 1) tb_error($sformatf("peer saw %0d FINs after the order, 1 expected", peer.conn[0].fins));
  if (peer.conn[0].stream_len != 64) tb_error($sformatf("peer holds %0d bytes before the FIN, 64 expected", peer.conn[0].stream_len));
endtask

// RTT ESTIMATOR

// The registers must equal the model for some run of samples that the measured round trips
// allow, since the engine's own tick phase is not visible. Each round trip stays below the RTO
// that the samples before it give (15, 18 and 17 ticks), because a timeout would cancel the sample.
task automatic test_rtt_estimator();
  localparam int TICK = 391;
  localparam int ORDERS = 4;
  int delays[ORDERS] = '{2000, 4000, 1200, 6000};
  rtt_state_t candidates[$], next[$];
  bit [31:0] srtt, rto;
  mst_strat_beat last;
  setup_sessions(1, 1'b0, 32'h6300_0000, 1'b0);
  host_timers(TICK, 1000, 100000, 1, 1000000);
  candidates.push_back('0);
  for (int k = 0; k < ORDERS; k++) begin
    int low, high;
    peer.delay_edges = delays[k];
    wait_tag_free(2'(k % 4));
    send_order(2'(k % 4), 0, TMPL_BIN, last);
    wait_tag_free(2'(k % 4));
    drain(delays[k] + 400);
    axil.read_ok(session_reg(0, REG_S_SRTT), srtt);
    axil.read_ok(session_reg(0, REG_S_RTO), rto);

    // every sample within two ticks of the delay the peer added
    low = delays[k] / TICK - 2;
    high = delays[k] / TICK + 3;
    next.delete();
    foreach (candidates[c])
      for (int r = (low < 0) ? 0 : low; r <= high; r++) begin
        rtt_state_t st;
        st = rtt_update(candidates[c], 32'(r), 32'd1, 32'd1000000);
        if ({1'b0, st.srtt} == srtt && st.rto == rto) next.push_back(st);
      end
    $display("measured: after sample %0d SRTT x8 %0d, RTO %0d ticks, %0d model paths agree", k, srtt, rto, next.size());
    if (next.size() == 0) begin
      tb_error($sformatf("SRTT %0d and RTO %0d match no model estimate for sample %0d", srtt, rto, k));
      break;
    end
    candidates = next;
  end
  peer.delay_edges = 20;
endtask

// DISPATCH
task automatic run_tcp(input string name, output bit found);
  found = 1'b1;
  case (name)
    "seq_wrap_retx":          fork test_seq_wrap_retx(); join
    "retx_reloaded_template": fork test_retx_reloaded_template(); join
    "rto_resend":             fork test_rto_resend(); join
    "dupack3":                fork test_dupack3(); join
    "rtt_estimator":          fork test_rtt_estimator(); join
    "zero_window":            fork test_zero_window(); join
    "persist_probe":          fork test_persist_probe(); join
    "persist_short_window":   fork test_persist_short_window(); join
    "blocked_arms_stream":    fork test_blocked_arms_stream(); join
    "status_fifo":            fork test_status_fifo(); join
    "fin_after_orders":       fork test_fin_after_orders(); join
    default:                  found = 1'b0;
  endcase
endtask
