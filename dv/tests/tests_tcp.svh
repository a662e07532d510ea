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

// SHORT WINDOW

localparam int TMPL_PLAIN = 6;   // 100 payload bytes without late fields

typedef enum int {
  HEAD_CONSERVATIVE,   // committed on its ARM beat
  HEAD_SPECULATIVE,    // speculative session, committed on its ARM beat
  HEAD_LATE_COMMIT,    // committed three ticks after its ARM
  HEAD_UNCOMMITTED,    // speculative session, committed after the first probe is answered
  HEAD_HOST            // host segment from the transmit ring
} short_head_t;

// Until the peer has seen count window probes of session s, or edge last_edge has passed. at is
// the edge on which the last of them arrived, or -1.
task automatic wait_probe(int s, int count, longint last_edge, output longint at);
  while (peer.conn[s].probe_edges.size() < count && edge_count <= last_edge) @(negedge clk);
  at = (peer.conn[s].probe_edges.size() >= count) ? peer.conn[s].probe_edges[count-1] : -1;
endtask

// First good data frame of session s kept from index from on, or null
function automatic mst_wire_frame first_data_frame(int s, int from);
  for (int i = from; i < sb.kept.size(); i++) begin
    parsed_t p;
    if (sb.kept[i].status != FRAME_GOOD) continue;
    p = parse_frame(sb.kept[i].without_fcs());
    if (p.ok && sb.session_of(p) == s && p.payload_len > 0) return sb.kept[i];
  end
  return null;
endfunction

// Whole frame against the model. SEQ and ACK come from the testbench's own counts and the flags are
// ACK and PSH, as an order and a descriptor with PSH both give. The window field and the
// identification are taken from the wire.
function automatic void short_window_frame(int s, mst_wire_frame w, bytes_t payload, bit [31:0] seq, string what);
  parsed_t p;
  tcp_fields_t h;
  p = parse_frame(w.without_fcs());
  h = p.h;
  h.seq = seq;
  h.ack = peer.conn[s].snd_nxt;
  h.flags = 8'h18;
  sb.compare(wire_frame(build_frame(sb.cfg[s], h, payload)), w.data, s, what);
  if (!p.tcp_sum_ok) tb_error($sformatf("%s: TCP checksum wrong", what));
endfunction

// The peer shows a window of 50 bytes and the head needs 100. Its first probe is answered with the
// same short window, and the update that opens the window to 65,535 is lost, so only a second probe
// can learn of it. The window field is taken unscaled.
task automatic short_window_case(short_head_t head);
  localparam int TICK = 100;
  localparam int BASE = 10;
  localparam int LENGTH = 100;
  localparam bit [15:0] SHORT = 16'd50;
  mst_strat_beat b;
  mst_wire_frame w;
  bytes_t payload;
  bit [31:0] seq, window;
  longint armed, ready, low, high, first, second, answer, opened;
  int sent, kept_from, delay;

  sb.keep_frames = 1'b1;
  if (head == HEAD_HOST) host_rings_setup(4, 4, 10, DMA_TX_RING);
  peer.conn[0].wscale = 4'd0;
  setup_sessions(1, head == HEAD_SPECULATIVE || head == HEAD_UNCOMMITTED, 32'h7500_0000, 1'b0);
  host_timers(TICK, 1000, BASE, 5, 40);
  template_must_load(0, TMPL_PLAIN, order_template(LENGTH));
  peer.conn[0].probe_edges.delete();
  seq = sb.snd_nxt[0];

  // short window, then the head
  peer.set_window(0, SHORT, edge_count);
  wait_edges(200);
  sb.window_blocked[0] = 1'b1;
  sent = sb.order_frames + sb.host_frames;
  case (head)
    HEAD_HOST: begin
      payload = host_payload(LENGTH, 0);
      armed = edge_count;
      host_segment_submit(0, payload);
    end
    HEAD_LATE_COMMIT, HEAD_UNCOMMITTED: begin
      b = arm(2'd0, 0, TMPL_PLAIN);
      wait_beat(b);
      armed = b.accepted_edge;
    end
    default: begin
      b = arm(2'd0, 0, TMPL_PLAIN, 0, 1'b1);
      wait_beat(b);
      armed = b.accepted_edge;
    end
  endcase
  if (head != HEAD_HOST) payload = sb.tmpl[0][TMPL_PLAIN].payload;
  ready = armed;
  if (head == HEAD_LATE_COMMIT) begin
    wait_edges(3 * TICK);
    b = ctrl(2'd0, 0, 1'b1, 1'b0);
    wait_beat(b);
    ready = b.accepted_edge;
  end

  // First probe, BASE ticks after the head is found waiting. A late commit may be that moment or
  // not, so its bound runs from the ARM to the commit. The DMA's fetch time is not specified, so a
  // host segment gets a loose upper bound only.
  low = armed + (BASE - 1) * TICK;
  high = ready + (BASE + 1) * TICK + 120;
  if (head == HEAD_HOST) high = armed + 3 * BASE * TICK;
  wait_probe(0, 1, high, first);
  if (first < 0) begin
    tb_error($sformatf("no window probe within %0d edges of the head", high - armed));
    return;
  end
  $display("measured: first probe %0d edges after the head, %0d after it was ready", first - armed, first - ready);
  if (first < low) tb_error($sformatf("first probe %0d edges after the head, %0d ticks expected", first - armed, BASE));

  // the answer shows the short window, and the update that opens it is lost
  answer = first + peer.delay_edges;
  peer.drop_window_updates = 1'b1;
  peer.set_window(0, 16'hffff, edge_count);
  peer.drop_window_updates = 1'b0;
  if (head == HEAD_UNCOMMITTED) begin
    while (edge_count < answer + 100) @(negedge clk);
    b = ctrl(2'd0, 0, 1'b1, 1'b0);
    wait_beat(b);
  end

  // The short window leaves the head waiting, so the timer starts afresh and the second probe
  // comes BASE ticks after the answer. The engine's tick phase is not seen at the ports, so one
  // tick of slack is allowed on each side, and 120 cycles more for the session scan and the link.
  low = answer + (BASE - 1) * TICK;
  high = answer + (BASE + 1) * TICK + 120;
  wait_probe(0, 2, high, second);
  if (second < 0) begin
    wait_probe(0, 2, answer + 12000, second);
    if (second < 0)
      tb_error($sformatf("no second window probe in the 12000 edges after the answer that showed %0d bytes, %0d ticks expected",
                         SHORT, BASE));
    else
      tb_error($sformatf("second window probe %0d edges after the answer that showed %0d bytes, %0d to %0d expected",
                         second - answer, SHORT, low - answer, high - answer));
    if (sb.order_frames + sb.host_frames != sent) tb_error("the head left while the peer's window was short");
    return;
  end
  $display("measured: second probe %0d edges after the answer to the first", second - answer);
  if (second < low)
    tb_error($sformatf("second window probe %0d edges after the answer, %0d to %0d expected", second - answer, low - answer,
                       high - answer));
  if (sb.order_frames + sb.host_frames != sent) tb_error("the head left while the peer's window was short");

  // The answer shows the open window and the head leaves. The peer's ACK of it is held back for
  // six ticks, below RTO_INIT, so the data is in flight for a while without a retransmission.
  opened = second + peer.delay_edges;
  kept_from = sb.kept.size();
  delay = peer.delay_edges;
  peer.delay_edges = 6 * TICK;
  sb.window_blocked[0] = 1'b0;
  w = null;
  while (w == null && edge_count < opened + 1000) begin
    @(negedge clk);
    w = first_data_frame(0, kept_from);
  end
  if (w == null) begin
    tb_error("head not sent within 1000 edges of the answer that opened the window");
    peer.delay_edges = delay;
    return;
  end
  if (w.start_edge <= opened) tb_error($sformatf("head started on edge %0d, before the open window reached the engine", w.start_edge));
  short_window_frame(0, w, payload, seq, (head == HEAD_HOST) ? "host segment" : "order frame");
  if (head == HEAD_HOST) begin
    if (sb.host_frames != sent + 1) tb_error($sformatf("%0d host frames after the window opened, 1 expected", sb.host_frames - sent));
  end else begin
    wait_tag_free(2'd0);
    if (sb.order_frames != sent + 1) tb_error($sformatf("%0d order frames after the window opened, 1 expected", sb.order_frames - sent));
  end
  axil.read_ok(session_reg(0, REG_S_SND_WND), window);
  if (window != 32'hffff) tb_error($sformatf("SND.WND %0d after the probe's answer, 65535 expected", window));

  // no probe while the data is in flight, nor once it is acknowledged with the window open
  while (peer.out_queue.size() > 0) @(negedge clk);
  peer.delay_edges = delay;
  wait_edges(50 * TICK);
  if (peer.conn[0].probe_edges.size() != 2)
    tb_error($sformatf("%0d window probes, 2 expected; the third arrived on edge %0d, %0d after the head started",
                       peer.conn[0].probe_edges.size(), peer.conn[0].probe_edges[2], peer.conn[0].probe_edges[2] - w.start_edge));
  if (peer.conn[0].rcv_nxt != seq + LENGTH) tb_error($sformatf("peer RCV.NXT %08h, %08h expected", peer.conn[0].rcv_nxt, seq + LENGTH));
  if (head == HEAD_HOST) begin
    wait_tx_consumed();
    host_final_check();
  end
endtask

task automatic test_short_window_probe();
  short_window_case(HEAD_CONSERVATIVE);
endtask

task automatic test_short_window_spec();
  short_window_case(HEAD_SPECULATIVE);
endtask

task automatic test_short_window_late_commit();
  short_window_case(HEAD_LATE_COMMIT);
endtask

task automatic test_short_window_uncommitted();
  short_window_case(HEAD_UNCOMMITTED);
endtask

task automatic test_short_window_host();
  short_window_case(HEAD_HOST);
endtask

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

// MSS OPTION AND CONGESTION WINDOW

localparam [19:0] TCP_REG_CWND     = 20'h50;
localparam [19:0] TCP_REG_SEND_MSS = 20'h64;

// MSS register of the session, MSS that the peer announces, timestamps offered by both, passive open
typedef struct {
  int peer_mss;
  int register_mss;
  bit ts;
  bit passive;
} mss_case_t;

task automatic mss_case_open(int s, mss_case_t k, bit [31:0] iss);
  bit [3:0] state;
  sb.cfg[s].mss = 16'(k.register_mss);
  session_setup(s, 1'b0, k.ts, 1'b0);
  for (int t = 0; t <= TMPL_MIN; t++) template_must_load(s, t, standard_template(t));
  peer.conn[s].mss = 16'(k.peer_mss);
  if (!k.passive) begin
    session_open(s, iss);
    return;
  end

  session_command(s, MST_CMD_LISTEN, 32'd0, 1'b0);
  peer.conn[s].iss = iss;
  peer.send_syn(s, edge_count);
  wait_peer_established(s);
  repeat (200) begin
    session_state(s, state);
    if (state == MST_STATE_ESTABLISHED) break;
    wait_edges(10);
  end
  if (state != MST_STATE_ESTABLISHED) tb_error($sformatf("session %0d: state %0d after the passive open", s, state));
  sb.open_session(s, peer.conn[s].irs);
  sb.cfg[s].ts_on = peer.conn[s].ts_on;
endtask

function automatic int case_smss(int s, mss_case_t k);
  return effective_send_mss(k.peer_mss, k.register_mss, peer.conn[s].ts_on);
endfunction

// The first SYN or SYN-ACK of session s on the wire, whole against the model and its MSS option
// alone. The engine's ISS on a passive open, its TSval and the IP ID are taken from the wire.
task automatic check_syn_mss(int s, mss_case_t k, bit [31:0] iss);
  bytes_t frame, expected;
  parsed_t p;
  tcp_fields_t h;
  int at;
  bit found;
  bit [15:0] offered;
  string kind;
  kind = k.passive ? "SYN-ACK" : "SYN";
  found = 1'b0;
  foreach (sb.kept[i]) begin
    if (sb.kept[i].status != FRAME_GOOD) continue;
    frame = sb.kept[i].without_fcs();
    p = parse_frame(frame);
    if (p.ok && sb.session_of(p) == s && p.h.flags[MST_TCP_SYN]) begin
      found = 1'b1;
      break;
    end
  end
  if (!found) begin
    tb_error($sformatf("session %0d: no %s on the wire", s, kind));
    return;
  end

  offered = 16'(offered_mss(k.register_mss));
  at = p.tcp_start + MST_TCP_HDR;
  $display("session %0d: %s offers MSS %0d, model %0d (register %0d)", s, kind, {frame[at+2], frame[at+3]}, offered,
           k.register_mss);
  if (frame[at] != 8'd2 || frame[at+1] != 8'd4 || {frame[at+2], frame[at+3]} != offered)
    tb_error($sformatf("session %0d: %s option bytes %02h %02h %02h %02h, model 02 04 %02h %02h", s, kind, frame[at],
                       frame[at+1], frame[at+2], frame[at+3], offered[15:8], offered[7:0]));

  h = p.h;
  h.seq = k.passive ? p.h.seq : iss;
  h.ack = k.passive ? iss + 1 : 32'd0;
  h.flags = k.passive ? 8'h12 : 8'h02;
  h.window = 16'hffff;
  h.tsecr = k.passive ? peer.ts_clock : 32'd0;
  expected = build_frame(sb.cfg[s], h, expected);
  if (frame.size() != expected.size())
    tb_error($sformatf("session %0d: %s of %0d bytes, model %0d", s, kind, frame.size(), expected.size()));
  else
    foreach (expected[i])
      if (frame[i] != expected[i]) begin
        tb_error($sformatf("session %0d: %s byte %0d is %02h, model %02h", s, kind, i, frame[i], expected[i]));
        break;
      end
endtask

task automatic check_cwnd(int s, mst_cwnd_model w, string what);
  bit [31:0] cwnd;
  axil.read_ok(session_reg(s, TCP_REG_CWND), cwnd);
  $display("session %0d %s: cwnd %0d, model %0d to %0d with SMSS %0d", s, what, cwnd, w.low, w.high, w.smss);
  if (!w.holds(cwnd)) tb_error($sformatf("session %0d %s: cwnd %0d, model %0d to %0d with SMSS %0d", s, what, cwnd, w.low,
                                         w.high, w.smss));
endtask

// Active and passive opens offer the MSS register, or 536 when it holds 0, and the effective send
// MSS follows from the same value
task automatic test_syn_mss_default();
  mss_case_t cases[4] = '{'{1460, 0, 1'b0, 1'b0}, '{1460, 0, 1'b1, 1'b1}, '{1460, 1200, 1'b1, 1'b0},
                          '{8960, 9000, 1'b0, 1'b1}};
  host_init();
  host_timers(391, 1000, 100, 50, 60000);
  sb.keep_frames = 1'b1;
  foreach (cases[s]) begin
    bit [31:0] iss, send_mss;
    iss = 32'h4400_0000 + 32'(s) * 32'h0100_0000;
    mss_case_open(s, cases[s], iss);
    check_syn_mss(s, cases[s], iss);
    axil.read_ok(session_reg(s, TCP_REG_SEND_MSS), send_mss);
    if (send_mss != case_smss(s, cases[s]))
      tb_error($sformatf("session %0d: effective send MSS %0d, model %0d", s, send_mss, case_smss(s, cases[s])));
  end
  conservative_orders(0, TMPL_BIN, 2);
  conservative_orders(1, TMPL_BIN, 2);
endtask

// cwnd once ESTABLISHED is the initial window of RFC 5681 with SMSS the effective send MSS
task automatic test_cwnd_smss();
  mss_case_t cases[7] = '{
      '{8960, 9000, 1'b0, 1'b0},   // limited to 1,460
      '{1460, 1460, 1'b1, 1'b0},   // less the timestamp option
      '{1460, 0, 1'b1, 1'b0},      // 536 for register 0, less the option
      '{1100, 9000, 1'b1, 1'b0},   // the peer's MSS, below the step at 1,095 with the option
      '{1000, 1460, 1'b0, 1'b0},   // the peer's MSS
      '{8960, 9000, 1'b0, 1'b1},
      '{1460, 0, 1'b1, 1'b1}};
  host_init();
  host_timers(391, 1000, 100, 50, 60000);
  foreach (cases[s]) begin
    mst_cwnd_model w;
    mss_case_open(s, cases[s], 32'h4800_0000 + 32'(s) * 32'h0100_0000);
    w = new(case_smss(s, cases[s]));
    check_cwnd(s, w, cases[s].passive ? "after the passive open" : "after the active open");
  end
  for (int s = 0; s < 7; s++) conservative_orders(s, TMPL_BIN, 1);
endtask

// The loss window after a timeout is one SMSS, 1,460 bytes although both sides announce more. The
// peer drops the only order and holds its segments back 3,000 edges, so cwnd is read between the
// retransmission and its ACK. That ACK may then add at most one SMSS in slow start.
task automatic test_cwnd_rto_smss();
  localparam bit [31:0] ISS = 32'h4a00_0000;
  mss_case_t k = '{8960, 9000, 1'b0, 1'b0};
  mst_cwnd_model w;
  bit [31:0] una;
  host_init();
  host_timers(391, 1000, 20, 20, 60000);
  mss_case_open(0, k, ISS);
  w = new(case_smss(0, k));
  check_cwnd(0, w, "after the open");

  peer.delay_edges = 3000;
  peer.drop_in_count = 1;
  conservative_orders(0, TMPL_BIN, 1);
  wait_retransmissions(1, 40000);
  w.timeout(sb.snd_nxt[0] - (ISS + 1));
  check_cwnd(0, w, "after the timeout");

  drain();
  session_snd_una(0, una);
  if (una != sb.snd_nxt[0]) tb_error($sformatf("SND.UNA %08h after the ACK of the retransmission, SND.NXT %08h", una, sb.snd_nxt[0]));
  w.new_ack();
  check_cwnd(0, w, "after the ACK of the retransmission");
  peer.delay_edges = 20;
endtask

// Fast recovery with SMSS 1,460 although both sides announce more. The second of five orders is
// lost, and the peer holds its segments back 3,000 edges. The ACK of the first order comes ahead of
// the duplicates because the first ACK after the SYN-ACK brings the scaled window, which RFC 5681
// does not count as a duplicate. cwnd is read after the fast retransmit, after a fourth duplicate
// that the test sends at once, and after the ACK of the retransmission. ssthresh is 2 SMSS because
// the flight is four short orders.
task automatic test_cwnd_dupack_smss();
  localparam bit [31:0] ISS = 32'h4c00_0000;
  mss_case_t k = '{8960, 9000, 1'b0, 1'b0};
  mst_cwnd_model w;
  bit [31:0] una, flight;
  host_init();
  host_timers(391, 1000, 60000, 60000, 60000);
  mss_case_open(0, k, ISS);
  w = new(case_smss(0, k));
  check_cwnd(0, w, "after the open");

  peer.delay_edges = 3000;
  peer.drop_in_seq.push_back(ISS + 1 + 64);
  conservative_orders(0, TMPL_BIN, 5);
  wait_retransmissions(1, 20000);
  w.new_ack();
  flight = sb.snd_nxt[0] - (ISS + 1 + 64);
  repeat (3) w.duplicate_ack(flight);
  check_cwnd(0, w, "after the third duplicate ACK");

  peer.delay_edges = 20;
  peer.send(0, peer.conn[0].snd_nxt, ISS + 1 + 64, 8'h10, peer.conn[0].window, peer.none, 1'b0, edge_count);
  peer.delay_edges = 3000;
  wait_edges(200);
  w.duplicate_ack(flight);
  check_cwnd(0, w, "after the fourth duplicate ACK");

  drain();
  session_snd_una(0, una);
  if (una != sb.snd_nxt[0]) tb_error($sformatf("SND.UNA %08h after the ACK of the retransmission, SND.NXT %08h", una, sb.snd_nxt[0]));
  w.new_ack();
  check_cwnd(0, w, "after the ACK of the retransmission");
  peer.delay_edges = 20;
endtask

// TEMPLATE RELOAD BESIDE AN ABORTED FRAME

// Every write of a template load but the commit, with the responses counted. The scoreboard keeps
// the template it had, since the load is not yet committed.
task automatic template_writes(int s, int t, mst_template tmpl, output int okay, output int refused);
  bit [1:0] resp;
  bit [31:0] words[$];
  bit [19:0] addrs[$];
  okay = 0;
  refused = 0;
  template_select(s, t);
  addrs.push_back(REG_T_CMD);
  words.push_back(T_CMD_INVALIDATE);
  addrs.push_back(REG_T_LEN);
  words.push_back(tmpl.length());
  addrs.push_back(REG_T_BODYLEN);
  words.push_back(32'd0);
  addrs.push_back(REG_T_TRAILER);
  words.push_back(32'd0);
  addrs.push_back(REG_T_BALANCE);
  words.push_back(32'd0);
  for (int f = 0; f < FIELDS; f++) begin
    addrs.push_back(REG_T_FIELD + 20'(16 * f));
    words.push_back(32'd0);
  end
  for (int i = 0; i < tmpl.length(); i += 4) begin
    bit [31:0] word;
    for (int k = 0; k < 4; k++) word[8*k+:8] = (i + k < tmpl.length()) ? tmpl.payload[i+k] : 8'h00;
    addrs.push_back(REG_T_PAYLOAD + 20'(i));
    words.push_back(word);
  end
  foreach (addrs[i]) begin
    axil.write(addrs[i], words[i], resp);
    if (resp == MST_RESP_OKAY) okay++;
    else if (resp == MST_RESP_SLVERR) refused++;
    else tb_error($sformatf("template write to %05h answered %b", addrs[i], resp));
  end
endtask

// STATUS of the selected template. Selecting it again would clear bit 8.
task automatic template_status(output bit [31:0] status);
  axil.read_ok(REG_T_STATUS, status);
endtask

// Conservative order of session 1 that waits for its commit, then is committed and aborted in its
// payload. The commit write of template 'reloaded' is offered 'offset' edges before the abort.
task automatic cut_order_beside_commit(int reloaded, int offset, output bit [1:0] resp, output longint offered,
                                       output longint answered, output mst_strat_beat cut);
  mst_strat_beat b;
  mst_wire_frame w;
  longint abort_edge;
  template_select(1, reloaded);
  pcs.tx_starts.delete();
  b = ctrl(2'd0, 1, 1'b1, 1'b0);
  wait_start(w);
  abort_edge = edge_count + 16;
  cut = ctrl(2'd0, 1, 1'b0, 1'b1, abort_edge);
  offered = abort_edge - offset;
  while (edge_count < offered - 1) @(negedge clk);
  axil.write(REG_T_CMD, T_CMD_COMMIT, resp);
  answered = edge_count;
  wait_beat(cut);
  if (cut.accepted_edge != abort_edge) tb_error($sformatf("abort accepted on edge %0d, aimed at %0d", cut.accepted_edge, abort_edge));
endtask

// Session 1 is conservative. In the first case its order on template 6 waits for the commit
// while the host loads a new length and new bytes into template 6: every write must get SLVERR,
// the template stays valid and held with STATUS bit 8 set. The order is then committed and aborted in its payload
// around a commit write of template 6. That commit gets SLVERR if it is answered before the abort,
// and the template keeps its old length and bytes. It gets OKAY if it is offered after the order's
// status, and then takes the one staged descriptor set, last written for the other template, with
// template 6's own payload memory. The next order must carry what the commit left. A load after the
// order then brings the new bytes. In the second case
// template 7 is loaded while the order on template 6 waits, and its commit is placed around the
// abort of that order's frame. Every write and the commit must succeed, and the next orders of
// both templates must carry their own bytes, each checked by the scoreboard against the model.
task automatic test_reload_beside_abort();
  localparam int TMPL_HELD = 6;
  localparam int TMPL_OTHER = 7;
  mst_template fresh, other, held_memory, staged;
  mst_strat_beat a, cut, last;
  bit [31:0] status;
  bit [1:0] resp;
  longint offered, answered;
  int okay, refused, sent, outcome[2];
  setup_sessions(2, 1'b1, 32'h6600_0000, 1'b0, 64'b10);
  held_memory = order_template(256, 8'h41);
  template_must_load(1, TMPL_HELD, held_memory);
  staged = order_template(200, 8'h61);
  template_must_load(1, TMPL_OTHER, staged);
  outcome = '{0, 0};

  for (int offset = -4; offset <= 6; offset += 2) begin
    // same template, held by the waiting order
    fresh = order_template(250 - 3 * (offset + 4), 8'h30 + offset + 4);
    wait_tag_free(2'd0);
    a = arm(2'd0, 1, TMPL_HELD);
    wait_beat(a);
    wait_edges(4);
    template_writes(1, TMPL_HELD, fresh, okay, refused);
    template_status(status);
    if (okay != 0 || status[0] != 1'b1 || status[1] != 1'b1 || status[8] != 1'b1)
      tb_error($sformatf("held template: %0d of %0d writes taken, STATUS %03h, none taken and valid, held, refused expected",
                         okay, okay + refused, status[8:0]));
    cut_order_beside_commit(TMPL_HELD, offset, resp, offered, answered, cut);
    wait_tag_free(2'd0);
    if (answered < cut.accepted_edge && resp != MST_RESP_SLVERR)
      tb_error($sformatf("commit of the held template answered %b on edge %0d, before the abort on %0d", resp, answered,
                         cut.accepted_edge));
    if (resp != MST_RESP_OKAY && resp != MST_RESP_SLVERR) tb_error($sformatf("commit answered %b", resp));
    outcome[resp == MST_RESP_OKAY]++;
    $display("reload: commit of the held template offered %0d edges before the abort, answered %0d edges after it: %s",
             offset, answered - cut.accepted_edge, resp == MST_RESP_OKAY ? "OKAY" : "SLVERR");
    template_status(status);
    if (status[0] != 1'b1 || status[1] != 1'b0)
      tb_error($sformatf("held template after the cut order: STATUS %03h, valid and not held expected", status[8:0]));

    // An OKAY commit takes the staged set, whose only non-zero descriptor here is LEN, with the
    // bytes that template 6's payload memory holds.
    if (resp == MST_RESP_OKAY) begin
      mst_template taken;
      if (held_memory.length() < staged.length())
        tb_error($sformatf("staged length %0d beyond the %0d bytes written to template %0d", staged.length(),
                           held_memory.length(), TMPL_HELD));
      taken = new();
      for (int i = 0; i < staged.length(); i++) taken.payload.push_back(held_memory.payload[i]);
      sb.tmpl[1][TMPL_HELD] = taken;
      sb.tmpl_valid[1][TMPL_HELD] = 1'b1;
    end

    // the next order carries what the commit left, a load brings the new bytes
    sent = sb.order_frames;
    send_order(2'd1, 1, TMPL_HELD, last);
    wait_tag_free(2'd1);
    template_must_load(1, TMPL_HELD, fresh);
    held_memory = fresh;
    staged = fresh;
    send_order(2'd2, 1, TMPL_HELD, last);
    wait_tag_free(2'd2);
    drain(100);
    if (sb.order_frames != sent + 2) tb_error($sformatf("%0d of the 2 orders after the cut sent", sb.order_frames - sent));

    // other template, loaded and committed beside the cut order
    other = order_template(200, 8'h50 + offset + 4);
    wait_tag_free(2'd0);
    a = arm(2'd0, 1, TMPL_HELD);
    wait_beat(a);
    wait_edges(4);
    template_writes(1, TMPL_OTHER, other, okay, refused);
    if (refused != 0) tb_error($sformatf("%0d writes of a template that no order holds refused", refused));
    staged = other;
    cut_order_beside_commit(TMPL_OTHER, offset, resp, offered, answered, cut);
    wait_tag_free(2'd0);
    template_status(status);
    if (resp != MST_RESP_OKAY || status[0] != 1'b1 || status[7:4] != 4'd0)
      tb_error($sformatf("commit of a template that no order holds answered %b, STATUS %03h", resp, status[8:0]));
    else begin
      sb.tmpl[1][TMPL_OTHER] = other;
      sb.tmpl_valid[1][TMPL_OTHER] = 1'b1;
    end
    sent = sb.order_frames;
    send_order(2'd1, 1, TMPL_OTHER, last);
    wait_tag_free(2'd1);
    send_order(2'd2, 1, TMPL_HELD, last);
    wait_tag_free(2'd2);
    drain(100);
    if (sb.order_frames != sent + 2) tb_error($sformatf("%0d of the 2 orders after the cut sent", sb.order_frames - sent));
  end
  $display("measured: the commit of the held template got SLVERR %0d times and OKAY %0d times", outcome[0], outcome[1]);
  if (sb.outcome_count[MST_ST_ABORTED] != 12 || sb.frames_bad != 12)
    tb_error($sformatf("%0d aborted orders and %0d cut frames, 12 and 12 expected", sb.outcome_count[MST_ST_ABORTED],
                       sb.frames_bad));
  check_snd_nxt(1);
  check_counters(2, "end of test");
endtask

// DISPATCH
task automatic run_tcp(input string name, output bit found);
  found = 1'b1;
  case (name)
    "seq_wrap_retx":          fork test_seq_wrap_retx(); join
    "retx_reloaded_template": fork test_retx_reloaded_template(); join
    "reload_beside_abort":    fork test_reload_beside_abort(); join
    "rto_resend":             fork test_rto_resend(); join
    "dupack3":                fork test_dupack3(); join
    "rtt_estimator":          fork test_rtt_estimator(); join
    "zero_window":            fork test_zero_window(); join
    "persist_probe":          fork test_persist_probe(); join
    "persist_short_window":   fork test_persist_short_window(); join
    "blocked_arms_stream":    fork test_blocked_arms_stream(); join
    "short_window_probe":     fork test_short_window_probe(); join
    "short_window_spec":      fork test_short_window_spec(); join
    "short_window_late_commit": fork test_short_window_late_commit(); join
    "short_window_uncommitted": fork test_short_window_uncommitted(); join
    "short_window_host":      fork test_short_window_host(); join
    "status_fifo":            fork test_status_fifo(); join
    "fin_after_orders":       fork test_fin_after_orders(); join
    "syn_mss_default":        fork test_syn_mss_default(); join
    "cwnd_smss":              fork test_cwnd_smss(); join
    "cwnd_rto_smss":          fork test_cwnd_rto_smss(); join
    "cwnd_dupack_smss":       fork test_cwnd_dupack_smss(); join
    default:                  found = 1'b0;
  endcase
endtask
