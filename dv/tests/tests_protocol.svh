// RECEIVE REGISTERS
localparam [19:0] REG_RX             = 20'h02000;
localparam [19:0] REG_CACK_LIMIT     = REG_RX + 20'h000;
localparam [19:0] REG_CACK_INTERVAL  = REG_RX + 20'h004;
localparam [19:0] REG_RST_LIMIT      = REG_RX + 20'h008;
localparam [19:0] REG_RST_INTERVAL   = REG_RX + 20'h00c;
localparam [19:0] REG_CACK_SENT      = REG_RX + 20'h010;
localparam [19:0] REG_CACK_DROPPED   = REG_RX + 20'h014;
localparam [19:0] REG_RST_SENT       = REG_RX + 20'h018;
localparam [19:0] REG_RST_DROPPED    = REG_RX + 20'h01c;
localparam [19:0] REG_RX_FRAMES      = REG_RX + 20'h100;
localparam [19:0] REG_RX_RUNT        = REG_RX + 20'h104;
localparam [19:0] REG_RX_VERDICT     = REG_RX + 20'h108;   // first of the verdict counters

// Verdict counters in register order
localparam int VERDICTS = 19;
localparam string VERDICT_NAME[VERDICTS] = '{"bad", "dmac", "arp_reply", "arp_request", "arp_other", "etype",
    "ip_hdr", "ip_csum", "frag", "proto", "ip_dst", "tcp_hdr", "tcp_csum", "no_session", "vlan", "closed",
    "fifo_full", "sum_full", "accepted"};

typedef struct {
  bit [31:0] frames;
  bit [31:0] runts;
  bit [31:0] verdict[VERDICTS];
  bit [31:0] cack_sent;
  bit [31:0] cack_dropped;
  bit [31:0] rst_sent;
  bit [31:0] rst_dropped;
} rx_counts_t;

task automatic read_rx_counts(output rx_counts_t c);
  axil.read_ok(REG_RX_FRAMES, c.frames);
  axil.read_ok(REG_RX_RUNT, c.runts);
  for (int v = 0; v < VERDICTS; v++) axil.read_ok(REG_RX_VERDICT + 20'(4 * v), c.verdict[v]);
  axil.read_ok(REG_CACK_SENT, c.cack_sent);
  axil.read_ok(REG_CACK_DROPPED, c.cack_dropped);
  axil.read_ok(REG_RST_SENT, c.rst_sent);
  axil.read_ok(REG_RST_DROPPED, c.rst_dropped);
endtask

function automatic int verdict_index(string name);
  foreach (VERDICT_NAME[v]) if (VERDICT_NAME[v] == name) return v;
  return -1;
endfunction

// Counter changes against the expected verdicts
function automatic void check_verdicts(string what, rx_counts_t first, rx_counts_t last, int expected[VERDICTS],
                                       int runts = 0);
  int total;
  total = runts;
  for (int v = 0; v < VERDICTS; v++) begin
    total += expected[v];
    if (last.verdict[v] - first.verdict[v] != expected[v])
      tb_error($sformatf("%s: verdict counter %s moved by %0d, %0d expected", what, VERDICT_NAME[v],
                         last.verdict[v] - first.verdict[v], expected[v]));
  end
  if (last.runts - first.runts != runts)
    tb_error($sformatf("%s: runt counter moved by %0d, %0d expected", what, last.runts - first.runts, runts));
  if (last.frames - first.frames != total)
    tb_error($sformatf("%s: frame counter moved by %0d, %0d expected", what, last.frames - first.frames, total));
endfunction

// TIMER TICKS

localparam int TICK = 391;

function automatic longint tick_now();
  return (edge_count - sb.instr.origin) / TICK;
endfunction

// Waits until 'offset' cycles into tick 'tick'
task automatic wait_tick(longint tick, int offset = 0);
  while (edge_count < sb.instr.origin + tick * TICK + offset) @(posedge clk);
endtask

// SEGMENTS FROM THE SCAPY CASES

bytes_t protocol_cases[string];

task automatic load_protocol_cases();
  if (protocol_cases.size() == 0) load_cases("dv/tests/cases/protocol_segments.txt", protocol_cases);
endtask

function automatic bytes_t protocol_case(string name);
  bytes_t none;
  if (!protocol_cases.exists(name)) begin
    tb_error($sformatf("scapy case %s is missing", name));
    return none;
  end
  return protocol_cases[name];
endfunction

// ENGINE FRAMES KEPT BY THE SCOREBOARD

// Good TCP frames with RST set that left after kept entry 'from'
function automatic void resets_since(int from, ref parsed_t resets[$], ref bytes_t frames[$]);
  resets.delete();
  frames.delete();
  for (int i = from; i < sb.kept.size(); i++) begin
    parsed_t p;
    bytes_t f;
    if (sb.kept[i].status != FRAME_GOOD) continue;
    f = sb.kept[i].without_fcs();
    p = parse_frame(f);
    if (p.ok && p.h.flags[MST_TCP_RST]) begin
      resets.push_back(p);
      frames.push_back(f);
    end
  end
endfunction

function automatic int good_frames_since(int from);
  int n = 0;
  for (int i = from; i < sb.kept.size(); i++) if (sb.kept[i].status == FRAME_GOOD) n++;
  return n;
endfunction

function automatic bit [47:0] mac_at(bytes_t f, int at);
  bit [47:0] m;
  for (int i = 0; i < 6; i++) m = {m[39:0], f[at+i]};
  return m;
endfunction

// The reply to segment 'in' must carry the model's reset, addressed back to its sender
function automatic void check_reset_reply(string what, bytes_t in, parsed_t reply, bytes_t reply_frame);
  parsed_t p;
  rst_reply_t r;
  p = parse_frame(in);
  r = unmatched_reply(p.h, p.payload_len);
  if (reply.src_ip != p.dst_ip || reply.dst_ip != p.src_ip || reply.src_port != p.dst_port ||
      reply.dst_port != p.src_port)
    tb_error($sformatf("%s: reset sent from %08h:%0d to %08h:%0d", what, reply.src_ip, reply.src_port, reply.dst_ip,
                       reply.dst_port));
  if (mac_at(reply_frame, 0) != mac_at(in, 6)) tb_error($sformatf("%s: reset not sent to the segment's source MAC", what));
  if (reply.h.flags != r.flags) tb_error($sformatf("%s: reset flags %02h, model %02h", what, reply.h.flags, r.flags));
  if (reply.h.seq != r.seq) tb_error($sformatf("%s: reset SEQ %08h, model %08h", what, reply.h.seq, r.seq));
  if (r.flags[MST_TCP_ACK] && reply.h.ack != r.ack)
    tb_error($sformatf("%s: reset ACK %08h, model %08h", what, reply.h.ack, r.ack));
  if (reply.payload_len != 0) tb_error($sformatf("%s: reset carries %0d payload bytes", what, reply.payload_len));
  if (!reply.ip_sum_ok || !reply.tcp_sum_ok) tb_error($sformatf("%s: reset checksum wrong", what));

  // whole frame against the model, addressed back to the segment, with the engine's IP ID
  begin
    mst_session_cfg c;
    tcp_fields_t h;
    bytes_t expected, none;
    c = new();
    c.local_mac = sb.cfg[0].local_mac;
    c.local_ip = sb.cfg[0].local_ip;
    c.peer_mac = mac_at(in, 6);
    c.peer_ip = p.src_ip;
    c.local_port = p.dst_port;
    c.peer_port = p.src_port;
    c.vlan_en = p.vlan;
    c.vlan_tci = p.vlan_tci;
    c.ts_on = 1'b0;
    h = '{default: 0};
    h.seq = r.seq;
    h.ack = r.ack;
    h.flags = r.flags;
    h.ip_id = reply.h.ip_id;
    expected = build_frame(c, h, none);
    while (expected.size() < MST_MIN_FRAME) expected.push_back(8'h00);
    foreach (expected[i])
      if (i >= reply_frame.size() || reply_frame[i] != expected[i]) begin
        tb_error($sformatf("%s: reset byte %0d differs from the model", what, i));
        break;
      end
    if (reply_frame.size() != expected.size())
      tb_error($sformatf("%s: reset of %0d bytes, model %0d", what, reply_frame.size(), expected.size()));
  end
endfunction

// One segment of the scapy cases, then every reset it drew
task automatic send_case_and_collect(string name, int settle, ref parsed_t resets[$], ref bytes_t frames[$]);
  int from;
  from = sb.kept.size();
  peer.send_raw(0, protocol_case(name), edge_count);
  wait_edges(settle);
  resets_since(from, resets, frames);
endtask

// UNMATCHED SEGMENTS

// An unknown port and the CLOSED session 1 each get the reset of RFC 9293 section 3.10.7.1, a reset
// gets no reply, and a tagged segment gets a tagged reset.
task automatic test_unmatched_rst();
  string names[$];
  parsed_t resets[$];
  bytes_t frames[$];
  rst_reply_t r;
  rx_counts_t first, last;
  int expected[VERDICTS];
  int replies;
  bit [31:0] value;
  load_protocol_cases();
  setup_sessions(1, 1'b0, 32'h5000_0000, 1'b0);
  session_setup(1, 1'b0, 1'b0, 1'b0);
  sb.keep_frames = 1'b1;
  sb.accept_foreign = 1'b1;

  // reset values of the limits
  axil.read_ok(REG_RST_LIMIT, value);
  if (value != 200) tb_error($sformatf("RST_LIMIT reads %0d after reset", value));
  axil.read_ok(REG_RST_INTERVAL, value);
  if (value != 1000000) tb_error($sformatf("RST_INTERVAL reads %0d after reset", value));

  read_rx_counts(first);
  names = '{"unknown_ack", "unknown_syn", "unknown_data", "unknown_fin", "unknown_ack_data", "unknown_rst",
            "unknown_rst_ack", "unknown_ack_vlan", "closed_ack", "closed_syn", "closed_data", "closed_fin",
            "closed_ack_data", "closed_rst", "closed_rst_ack"};
  replies = 0;
  foreach (expected[v]) expected[v] = 0;
  foreach (names[i]) begin
    parsed_t p;
    p = parse_frame(protocol_case(names[i]));
    r = unmatched_reply(p.h, p.payload_len);
    expected[verdict_index(names[i].substr(0, 5) == "closed" ? "closed" : "no_session")]++;
    replies += r.send;
    send_case_and_collect(names[i], 600, resets, frames);
    if (!r.send && resets.size() != 0) tb_error($sformatf("%s: %0d resets sent in reply to a reset", names[i], resets.size()));
    if (r.send && resets.size() != 1) tb_error($sformatf("%s: %0d resets sent, 1 expected", names[i], resets.size()));
    if (r.send && resets.size() > 0) begin
      check_reset_reply(names[i], protocol_case(names[i]), resets[0], frames[0]);
      if (resets[0].h.window != 0) tb_error($sformatf("%s: reset window %0d", names[i], resets[0].h.window));
      if (resets[0].vlan != p.vlan || (p.vlan && resets[0].vlan_tci != p.vlan_tci))
        tb_error($sformatf("%s: reset tag %0b TCI %04h, segment tag %0b TCI %04h", names[i], resets[0].vlan,
                           resets[0].vlan_tci, p.vlan, p.vlan_tci));
    end
  end
  wait_edges(100);
  read_rx_counts(last);
  check_verdicts("unmatched segments", first, last, expected);
  if (last.rst_sent - first.rst_sent != replies)
    tb_error($sformatf("RST_SENT moved by %0d, %0d resets expected", last.rst_sent - first.rst_sent, replies));
  if (last.rst_dropped != first.rst_dropped) tb_error($sformatf("RST_DROPPED moved under the limit"));

  // the open session was not disturbed
  conservative_orders(0, TMPL_BIN, 2);
  drain();
endtask

// SYN IN A PASSIVE SYN-RCVD

// SYN-ACK of session s against the model, with the engine's ISS, window and IP ID from the wire
function automatic bit [31:0] check_syn_ack(int s, int index, bit [31:0] peer_seq);
  bytes_t f, expected;
  parsed_t p;
  tcp_fields_t h;
  if (peer.conn[s].frames_in.size() <= index) return 32'd0;
  f = peer.conn[s].frames_in[index];
  p = parse_frame(f);
  h = p.h;
  h.ack = peer_seq + 1;
  h.flags = 8'h12;
  expected = build_frame(sb.cfg[s], h, expected);
  foreach (expected[i])
    if (i >= f.size() || f[i] != expected[i]) begin
      tb_error($sformatf("session %0d frame %0d: SYN-ACK byte %0d differs from the model", s, index, i));
      break;
    end
  return p.h.seq;
endfunction

// A SYN in the window of a SYN-RCVD entered from LISTEN returns the session to LISTEN and sends
// nothing, one outside the window gets an ACK, and the session then opens normally.
task automatic test_syn_rcvd_listen();
  localparam int S = 2;
  parsed_t p;
  bit [31:0] iss, iss_again;
  int seen;
  mst_strat_beat last;
  load_protocol_cases();
  setup_sessions(0, 1'b0);
  host_timers(391, 1000, 20, 20, 60000);
  session_setup(S, 1'b0, 1'b0, 1'b0);
  for (int t = 0; t <= TMPL_MIN; t++) template_must_load(S, t, standard_template(t));
  peer.conn[S].scripted = 1'b1;
  session_command(S, MST_CMD_LISTEN, 32'd0, 1'b0);
  expect_state(S, MST_STATE_LISTEN, "after the passive open");

  peer.send_raw(S, protocol_case("listen_syn"), edge_count);
  wait_peer_frames(S, 1);
  iss = check_syn_ack(S, 0, 32'h6000_0000);
  expect_state(S, MST_STATE_SYN_RCVD, "after the SYN");

  // outside the window: an ordinary ACK
  peer.send_raw(S, protocol_case("listen_syn_outside"), edge_count);
  wait_peer_frames(S, 2);
  expect_segment(S, 1, 8'h10, iss + 1, 32'h6000_0001);
  expect_state(S, MST_STATE_SYN_RCVD, "after a SYN outside the window");

  // inside the window: back to LISTEN, and no SYN-ACK retransmission after four initial RTOs
  seen = peer.conn[S].frames_in.size();
  peer.send_raw(S, protocol_case("listen_syn_in_window"), edge_count);
  wait_edges(400);
  expect_state(S, MST_STATE_LISTEN, "after a SYN in the window");
  if (test_errors != 0) return;
  wait_edges(4 * 20 * 391);
  if (peer.conn[S].frames_in.size() != seen)
    tb_error($sformatf("%0d frames sent after the session returned to LISTEN", peer.conn[S].frames_in.size() - seen));

  // a new SYN opens the session
  peer.send_raw(S, protocol_case("listen_syn_again"), edge_count);
  wait_peer_frames(S, seen + 1);
  iss_again = check_syn_ack(S, seen, 32'h6200_0000);
  expect_state(S, MST_STATE_SYN_RCVD, "after the new SYN");
  begin
    mst_peer_conn c;
    c = peer.conn[S];
    p = parse_frame(c.frames_in[seen]);
    c.irs = iss_again;
    c.rcv_nxt = iss_again + 1;
    c.snd_nxt = 32'h6200_0001;
    c.snd_una = 32'h6200_0001;
    c.ts_on = 1'b0;
    c.stream.delete();
    c.held.delete();
    c.stream_len = 0;
    c.scripted = 1'b0;
    c.state = PEER_ESTABLISHED;
    peer.send_ack(S, edge_count);
  end
  wait_edges(400);
  expect_state(S, MST_STATE_ESTABLISHED, "after the ACK of the new SYN-ACK");
  sb.open_session(S, iss_again);
  conservative_orders(S, TMPL_BIN, 2);
  drain();
endtask

// VLAN CHECK

// Session 0 is untagged and session 1 carries VLAN 100. Each case sends four payload bytes with the
// given tag and must be taken exactly when the VLAN IDs agree.
typedef struct {
  int        session;
  bit        with_tag;
  bit [15:0] tci;
  bit        taken;
} vlan_case_t;

task automatic test_vlan_mismatch();
  vlan_case_t cases[$];
  rx_counts_t first, last;
  int expected[VERDICTS];
  bytes_t payload;
  setup_sessions(2, 1'b0, 32'h5100_0000, 1'b1);
  axil.write_ok(REG_DELACK_TICKS, 32'd4);
  sb.keep_frames = 1'b1;
  cases.push_back('{1, 1'b1, 16'h0065, 1'b0});
  cases.push_back('{1, 1'b0, 16'h0000, 1'b0});
  cases.push_back('{0, 1'b1, 16'h0064, 1'b0});
  cases.push_back('{0, 1'b1, 16'ha000, 1'b1});
  cases.push_back('{1, 1'b1, 16'he064, 1'b1});
  payload = '{8'h51, 8'h52, 8'h53, 8'h54};
  foreach (expected[v]) expected[v] = 0;

  read_rx_counts(first);
  foreach (cases[i]) begin
    mst_peer_conn c;
    bit keep_vlan;
    bit [15:0] keep_tci;
    bit [31:0] rcv_before, rcv_after;
    int from, replies;
    c = peer.conn[cases[i].session];
    axil.read_ok(session_reg(cases[i].session, REG_S_RCV_NXT), rcv_before);
    from = sb.kept.size();
    keep_vlan = c.vlan_en;
    keep_tci = c.vlan_tci;
    c.vlan_en = cases[i].with_tag;
    c.vlan_tci = cases[i].tci;
    peer.send(cases[i].session, c.snd_nxt, c.rcv_nxt, 8'h18, c.window, payload, 1'b0, edge_count);
    c.vlan_en = keep_vlan;
    c.vlan_tci = keep_tci;
    if (cases[i].taken) c.snd_nxt += payload.size();
    expected[verdict_index(cases[i].taken ? "accepted" : "vlan")]++;
    wait_edges(3000);

    axil.read_ok(session_reg(cases[i].session, REG_S_RCV_NXT), rcv_after);
    if (rcv_after != rcv_before + (cases[i].taken ? payload.size() : 0))
      tb_error($sformatf("case %0d: RCV.NXT moved from %08h to %08h", i, rcv_before, rcv_after));
    replies = good_frames_since(from);
    if (!cases[i].taken && replies != 0) tb_error($sformatf("case %0d: %0d frames sent for a dropped segment", i, replies));
    if (cases[i].taken && replies == 0) tb_error($sformatf("case %0d: the taken segment was not acknowledged", i));
  end
  read_rx_counts(last);
  check_verdicts("VLAN cases", first, last, expected);
  conservative_orders(1, TMPL_BIN, 1);
  drain();
endtask

// PARSER VERDICTS

// Counters of one frame sent alone, which must move only its own verdict counter
task automatic one_verdict(string what, string verdict, bytes_t frame, bit corrupt_fcs = 1'b0, bit runt = 1'b0);
  rx_counts_t first, last;
  int expected[VERDICTS];
  foreach (expected[v]) expected[v] = 0;
  if (!runt) expected[verdict_index(verdict)] = 1;
  read_rx_counts(first);
  pcs.rx_pad = !runt;
  pcs.send_frame(frame, corrupt_fcs);
  wait_edges(200);
  pcs.rx_pad = 1'b1;
  read_rx_counts(last);
  check_verdicts(what, first, last, expected, runt);
endtask

// Every verdict once, each frame alone, then the RX FIFO filled with the receive ring off
task automatic test_parser_verdicts();
  rx_counts_t first, last;
  int expected[VERDICTS];
  bytes_t payload;
  load_protocol_cases();
  setup_sessions(1, 1'b0, 32'h5200_0000, 1'b0);
  session_setup(1, 1'b0, 1'b0, 1'b0);
  sb.keep_frames = 1'b1;
  sb.accept_foreign = 1'b1;
  read_rx_counts(first);

  foreach (VERDICT_NAME[v]) begin
    string name;
    name = {"verdict_", VERDICT_NAME[v]};
    if (protocol_cases.exists(name)) one_verdict(name, VERDICT_NAME[v], protocol_case(name));
  end
  one_verdict("bad FCS", "bad", protocol_case("verdict_closed"), 1'b1);
  one_verdict("runt", "", protocol_case("verdict_runt"), 1'b0, 1'b1);
  payload = '{8'h48, 8'h45, 8'h4c, 8'h4c, 8'h4f};
  begin
    rx_counts_t a, b;
    foreach (expected[v]) expected[v] = 0;
    expected[verdict_index("accepted")] = 1;
    read_rx_counts(a);
    peer.send_data(0, payload, edge_count);
    wait_edges(300);
    read_rx_counts(b);
    check_verdicts("in-order segment", a, b, expected);
  end

  // The receive ring is off, so committed payload keeps its rows until a header write is answered,
  // which never happens here. The 5-byte segment above keeps one row, so the 512 rows of 32 bytes
  // hold 15 segments of 1,024 bytes (32 rows each), and the 16th and 17th find too few rows.
  begin
    rx_counts_t a, b;
    bytes_t big;
    for (int i = 0; i < 1024; i++) big.push_back(8'(i));
    foreach (expected[v]) expected[v] = 0;
    expected[verdict_index("accepted")] = 15;
    expected[verdict_index("fifo_full")] = 2;
    read_rx_counts(a);
    for (int k = 0; k < 17; k++) begin
      peer.send_data(0, big, edge_count);
      wait_edges(200);
    end
    wait_edges(500);
    read_rx_counts(b);
    check_verdicts("RX FIFO filled", a, b, expected);
  end

  read_rx_counts(last);
  if (last.verdict[verdict_index("sum_full")] != 0)
    tb_error($sformatf("summary-full counter reads %0d, the test gives no cause", last.verdict[verdict_index("sum_full")]));
  check_streams = 1'b1;
endtask

// CHALLENGE ACK LIMIT

// Pure ACKs of session s sent after kept entry 'from'
function automatic int acks_since(int s, int from);
  int n = 0;
  for (int i = from; i < sb.kept.size(); i++) begin
    parsed_t p;
    if (sb.kept[i].status != FRAME_GOOD) continue;
    p = parse_frame(sb.kept[i].without_fcs());
    if (p.ok && sb.session_of(p) == s && p.h.flags == 8'h10 && p.payload_len == 0) n++;
  end
  return n;
endfunction

// An RST in the window but not at RCV.NXT, or a SYN at RCV.NXT, on an open session
function automatic void send_challenge_trigger(int s, int k);
  mst_peer_conn c;
  bytes_t none;
  c = peer.conn[s];
  if (k % 2 == 0) peer.send(s, c.snd_nxt + 32'd1000, 32'd0, 8'h04, 16'd0, none, 1'b0, edge_count);
  else peer.send(s, c.snd_nxt, 32'd0, 8'h02, c.window, none, 1'b0, edge_count);
endfunction

// Triggers 150 edges apart, so that each granted challenge ACK leaves before the next trigger
task automatic challenge_burst(mst_reply_limiter limiter, int count, string what);
  for (int k = 0; k < count; k++) begin
    int from, acks;
    bit granted;
    from = sb.kept.size();
    granted = limiter.request(tick_now());
    send_challenge_trigger(0, k);
    wait_edges(150);
    acks = acks_since(0, from);
    if (acks != int'(granted))
      tb_error($sformatf("%s, trigger %0d: %0d challenge ACKs, model %0d", what, k, acks, granted));
  end
endtask

// Writes new limits in the tick before a multiple of the interval, so the window in progress ends
// on that multiple and the next windows start on multiples of it
task automatic set_limits(bit [19:0] limit_reg, bit [19:0] interval_reg, mst_reply_limiter limiter, int limit,
                          int interval, output longint restart);
  restart = ((tick_now() + 2) / interval + 1) * interval;
  wait_tick(restart - 1, 100);
  axil.write_ok(limit_reg, limit);
  axil.write_ok(interval_reg, interval);
  if (tick_now() != restart - 1) tb_error($sformatf("limit writes ended in tick %0d, %0d aimed at", tick_now(), restart - 1));
  limiter.set(limit, interval, restart);
endtask

task automatic test_challenge_ack_limit();
  mst_reply_limiter limiter;
  rx_counts_t first, last;
  bit [31:0] value;
  longint restart;
  setup_sessions(1, 1'b0, 32'h5300_0000, 1'b0);
  sb.keep_frames = 1'b1;
  axil.read_ok(REG_CACK_LIMIT, value);
  if (value != 10) tb_error($sformatf("CACK_LIMIT reads %0d after reset", value));
  axil.read_ok(REG_CACK_INTERVAL, value);
  if (value != 5000000) tb_error($sformatf("CACK_INTERVAL reads %0d after reset", value));
  limiter = new(10, 5000000);
  read_rx_counts(first);

  // reset values: 16 triggers in the first window
  challenge_burst(limiter, 16, "reset limits");

  // 3 per window of 8 ticks, bursts of 5 placed in the middle of three windows
  set_limits(REG_CACK_LIMIT, REG_CACK_INTERVAL, limiter, 3, 8, restart);
  for (int w = 0; w < 3; w++) begin
    wait_tick(restart + 8 * w + 2);
    challenge_burst(limiter, 5, $sformatf("limit 3, window %0d", w));
  end

  // a limit of 0 grants none
  axil.write_ok(REG_CACK_LIMIT, 32'd0);
  limiter.limit = 0;
  challenge_burst(limiter, 3, "limit 0");

  read_rx_counts(last);
  if (last.cack_sent - first.cack_sent != limiter.granted)
    tb_error($sformatf("CACK_SENT moved by %0d, model %0d", last.cack_sent - first.cack_sent, limiter.granted));
  if (last.cack_dropped - first.cack_dropped != limiter.refused)
    tb_error($sformatf("CACK_DROPPED moved by %0d, model %0d", last.cack_dropped - first.cack_dropped, limiter.refused));
  $display("challenge ACKs: %0d granted and %0d refused by the model", limiter.granted, limiter.refused);

  // the session is still open and sends orders
  conservative_orders(0, TMPL_BIN, 2);
  drain();
endtask

// RESET REPLY LIMIT

// Sends flood cases first to first + count - 1 at once, and checks that each reset sent matches the model
task automatic reset_flood(int first, int count, mst_reply_limiter limiter, output int granted, output int sent);
  int from;
  parsed_t resets[$];
  bytes_t frames[$];
  from = sb.kept.size();
  granted = 0;
  for (int k = first; k < first + count; k++) begin
    peer.send_raw(0, protocol_case($sformatf("flood_%02d", k % 64)), edge_count);
    if (limiter.request(tick_now())) granted++;
  end
  wait_edges(40 * count + 400);
  resets_since(from, resets, frames);
  sent = resets.size();
  foreach (resets[i])
    check_reset_reply($sformatf("flood reset to port %0d", resets[i].dst_port),
                      protocol_case($sformatf("flood_%02d", resets[i].dst_port - 9200)), resets[i], frames[i]);
endtask

task automatic test_rst_flood();
  mst_reply_limiter limiter;
  rx_counts_t first, last;
  longint restart;
  int granted, sent, total_sent, samples;
  mst_strat_beat b;
  load_protocol_cases();
  setup_sessions(1, 1'b0, 32'h5400_0000, 1'b0);
  sb.keep_frames = 1'b1;
  sb.accept_foreign = 1'b1;
  limiter = new(200, 1000000);
  pcs.rx_ipg = 20;
  read_rx_counts(first);

  // reset values: 64 segments in the first window are all answered
  reset_flood(0, 64, limiter, granted, sent);
  if (sent != granted) tb_error($sformatf("reset limits: %0d resets for 64 segments, model %0d", sent, granted));
  total_sent = sent;

  // 4 per window of 8 ticks, bursts of 8 in the middle of three windows
  set_limits(REG_RST_LIMIT, REG_RST_INTERVAL, limiter, 4, 8, restart);
  for (int w = 0; w < 3; w++) begin
    wait_tick(restart + 8 * w + 2);
    reset_flood(8 * w, 8, limiter, granted, sent);
    if (sent != granted) tb_error($sformatf("limit 4, window %0d: %0d resets for 8 segments, model %0d", w, sent, granted));
    total_sent += sent;
  end
  read_rx_counts(last);
  if (last.rst_sent - first.rst_sent != total_sent)
    tb_error($sformatf("RST_SENT moved by %0d, %0d resets seen", last.rst_sent - first.rst_sent, total_sent));
  if (last.rst_dropped - first.rst_dropped != limiter.refused)
    tb_error($sformatf("RST_DROPPED moved by %0d, model %0d", last.rst_dropped - first.rst_dropped, limiter.refused));

  // A flood at the full receive rate with a conservative order every 60 edges, which finds no
  // other order on the link. Resets rank below orders, so no commit waits more than one frame
  // (11 edges) beyond the idle-link target of 8.
  axil.write_ok(REG_RST_LIMIT, 32'd1000);
  limiter.limit = 1000;
  pcs.rx_ipg = 12;
  first = last;
  sb.latency.commit_to_start_worst = -1;
  samples = sb.latency.commit_samples;
  fork
    reset_flood(0, 64, limiter, granted, sent);
    for (int k = 0; k < 12; k++) begin
      wait_edges(60);
      wait_tag_free(2'(k % 4));
      send_order(2'(k % 4), 0, TMPL_MIN, b);
    end
  join
  drain();
  read_rx_counts(last);
  if (last.rst_sent - first.rst_sent != sent)
    tb_error($sformatf("flood beside orders: RST_SENT moved by %0d, %0d resets seen", last.rst_sent - first.rst_sent, sent));
  if ((last.rst_sent - first.rst_sent) + (last.rst_dropped - first.rst_dropped) != 64)
    tb_error($sformatf("flood beside orders: %0d accepted and %0d dropped of 64 requests", last.rst_sent - first.rst_sent,
                       last.rst_dropped - first.rst_dropped));
  $display("measured: commit to start word %0d edges during the reset flood, %0d resets sent", sb.latency.commit_to_start_worst, sent);
  if (sb.latency.commit_samples - samples != 12)
    tb_error($sformatf("%0d of 12 orders measured during the flood", sb.latency.commit_samples - samples));
  if (sb.latency.commit_to_start_worst > 8 + 11)
    tb_error($sformatf("commit to start word %0d edges during the flood, at most 19 expected", sb.latency.commit_to_start_worst));
endtask

// SEND MSS OF HOST SEGMENTS

// Data frames of session s that left after kept entry 'from' with more payload than 'limit'
function automatic int frames_above(int s, int from, int limit);
  int n = 0;
  for (int i = from; i < sb.kept.size(); i++) begin
    parsed_t p;
    if (sb.kept[i].status != FRAME_GOOD) continue;
    p = parse_frame(sb.kept[i].without_fcs());
    if (p.ok && sb.session_of(p) == s && p.payload_len > limit) n++;
  end
  return n;
endfunction

// Both peers announce MSS 536. Session 0 has no timestamps and session 1 has them, so their
// effective send MSS differ by the option. Longer segments complete with TOO_LONG and send nothing.
task automatic test_host_mss();
  localparam bit [7:0] TX_TOO_LONG = 8'd1;
  int lengths[2][$];
  int limit[2];
  bit refused[$];
  int done_index;
  host_rings_setup(4, 4, 10, DMA_TX_RING | DMA_EVENT_RING);
  host_init();
  host_timers(391, 1000, 100, 50, 60000);
  for (int s = 0; s < 2; s++) begin
    session_setup(s, 1'b0, s == 1, 1'b0);
    for (int t = 0; t <= TMPL_MIN; t++) template_must_load(s, t, standard_template(t));
    peer.conn[s].mss = 16'd536;
    session_open(s, 32'h5500_0000 + 32'(s) * 32'h0100_0000);
    expect_open_records(s);
    limit[s] = effective_send_mss(536, sb.cfg[s].mss, sb.cfg[s].ts_on);
  end
  sb.keep_frames = 1'b1;
  wait_edges(100);

  lengths[0] = '{1000, limit[0] + 1, limit[0], 100};
  lengths[1] = '{1000, limit[1] + 1, limit[1], 200};
  foreach (lengths[s])
    foreach (lengths[s][k]) begin
      bit too_long;
      too_long = lengths[s][k] > limit[s];
      refused.push_back(too_long);
      host_segment_submit(s, host_payload(lengths[s][k], s), 8'h08, too_long);
      wait_edges(200);
    end
  conservative_orders(0, TMPL_BIN, 2);
  wait_tx_consumed();
  drain();
  host_final_check();

  for (int s = 0; s < 2; s++) begin
    $display("session %0d: effective send MSS %0d by the model", s, limit[s]);
    if (frames_above(s, 0, limit[s]) != 0) tb_error($sformatf("session %0d: a segment above %0d payload bytes left", s, limit[s]));
  end

  // completion status in submission order
  event_collect();
  done_index = 0;
  foreach (events_got[i])
    if (events_got[i].kind == EVENT_TX_DONE) begin
      if (done_index < refused.size() && events_got[i].status != (refused[done_index] ? TX_TOO_LONG : 8'd0))
        tb_error($sformatf("transmit completion %0d: status %0d, %0d expected", done_index, events_got[i].status,
                           refused[done_index] ? TX_TOO_LONG : 8'd0));
      done_index++;
    end
  event_check();
endtask

// RESET WITH A PREPARED HOST FRAME

// Every tag re-armed as soon as it is free, tags 0 and 1 on session s and tags 2 and 3 on session
// s + 1. An order of one session waits while the other streams, so an order is always ready for the
// link. One session alone leaves a gap at each decision, since its next order waits for it.
task automatic order_pressure(int s, int edges);
  longint stop_edge;
  stop_edge = edge_count + edges;
  for (int t = 0; t < 4; t++)
    fork
      automatic int tag = t;
      begin
        mst_strat_beat b;
        while (edge_count < stop_edge) begin
          wait_tag_free(2'(tag));
          send_order(2'(tag), s + tag / 2, TMPL_MIN, b);
        end
      end
    join_none
  wait fork;
endtask

// A 1,000-byte segment of session s with the order reserve at 2,040 blocks, which the DMA can take
// only when all 2,048 blocks are free
task automatic segment_with_every_block(int s, output bit sent);
  wait_edges(2000);
  axil.write_ok(REG_ORDER_RESERVE, 32'd2040);
  host_segment_submit(s, host_payload(1000, s));
  repeat (20000) begin
    if (sb.host_queue[s].size() == 0) break;
    @(negedge clk);
  end
  sent = sb.host_queue[s].size() == 0;
  axil.write_ok(REG_ORDER_RESERVE, 32'd1024);
  if (!sent) sb.host_queue[s].delete();
  else wait_tx_consumed();
endtask

// Session 0 has a 1,000-byte host segment waiting behind the orders of sessions 1 and 2 (the
// starvation guard is off) when it is aborted at a different point of the stream in each round.
// The segment must never leave, and after the reopen every block must have come back: with the
// order reserve at 2,040 of 2,048 blocks the DMA can take the 8 blocks of a new 1,000-byte segment
// only when all are free.
task automatic test_reset_prepared_host();
  localparam int ROUNDS = 6;
  bytes_t payload;
  int cancelled;
  bit sent;
  host_rings_setup(4, 4, 10, DMA_TX_RING | DMA_EVENT_RING);
  host_init();
  host_timers(391, 1000, 100, 50, 60000);
  session_setup(0, 1'b0, 1'b0, 1'b0);
  session_setup(1, 1'b0, 1'b0, 1'b1);
  session_setup(2, 1'b0, 1'b0, 1'b1);
  for (int s = 0; s < 3; s++) begin
    for (int t = 0; t <= TMPL_MIN; t++) template_must_load(s, t, standard_template(t));
    session_open(s, 32'h5600_0000 + 32'(s) * 32'h0100_0000);
  end
  sb.keep_frames = 1'b1;
  sb.keep_judged = 1'b0;
  axil.write_ok(REG_STARVE_LIMIT, 32'd0);
  wait_edges(100);

  // the reserve check itself, with no session reset
  segment_with_every_block(0, sent);
  if (!sent) begin
    tb_error("a segment needing every block was not sent before any reset");
    return;
  end

  for (int round = 0; round < ROUNDS; round++) begin
    longint abort_edge;
    int from;
    fork
      order_pressure(1, 1500);
      begin
        wait_edges(100);
        payload = host_payload(1000, 0);
        host_segment_submit(0, payload);
        wait_tx_consumed();
        wait_edges(10 + 37 * round);
        from = sb.kept.size();
        session_command(0, MST_CMD_ABORT, 32'd0, 1'b0);
        abort_edge = edge_count;
        sb.session_reset(0, abort_edge);
      end
    join
    drain();

    // a segment still queued was cancelled, one that left must have started before the abort
    if (sb.host_queue[0].size() > 0) begin
      cancelled++;
      sb.host_queue[0].delete();
    end
    for (int i = from; i < sb.kept.size(); i++) begin
      parsed_t p;
      p = parse_frame(sb.kept[i].without_fcs());
      if (sb.kept[i].status == FRAME_GOOD && p.ok && sb.session_of(p) == 0 && p.payload_len > 0 &&
          sb.kept[i].start_edge > abort_edge + 2)
        tb_error($sformatf("round %0d: session 0 sent %0d bytes after its abort", round, p.payload_len));
    end

    // reopen, then a segment that needs every block
    session_open(0, 32'h5700_0000 + 32'(round) * 32'h0010_0000);
    segment_with_every_block(0, sent);
    if (!sent) begin
      tb_error($sformatf("round %0d: the new segment needing every block was not sent", round));
      break;
    end
    conservative_orders(0, TMPL_BIN, 2);
    drain();
  end
  host_final_check();
  $display("measured: the host segment was still waiting at the abort in %0d of %0d rounds", cancelled, ROUNDS);
  if (cancelled == 0) tb_error("no round aborted the session while its host segment waited");
endtask

// FRAME HEADERS AFTER A REGISTER WRITE

// Edge on which s_axil_bvalid last rose, in the numbering of the monitors
longint bvalid_rise_edge;
logic   bvalid_seen;

always @(negedge clk) begin
  if (axil_bvalid === 1'b1 && !bvalid_seen) bvalid_rise_edge = edge_count;
  bvalid_seen = axil_bvalid === 1'b1;
end

// Header values that a write can change: 0 the peer MAC through the ARP cache, 1 LOCAL_MAC,
// 2 LOCAL_IP
function automatic bit [47:0] header_value(int kind);
  case (kind)
    0: return sb.cfg[0].peer_mac;
    1: return sb.cfg[0].local_mac;
    default: return {16'd0, sb.cfg[0].local_ip};
  endcase
endfunction

function automatic void model_header(int kind, bit [47:0] value);
  case (kind)
    0: sb.cfg[0].peer_mac = value;
    1: sb.cfg[0].local_mac = value;
    default: sb.cfg[0].local_ip = value[31:0];
  endcase
endfunction

// The peer follows at once, so that its replies reach the engine under the new addresses
function automatic void peer_header(int kind, bit [47:0] value);
  case (kind)
    0: peer.conn[0].mac = value;
    1: peer.conn[0].dut_mac = value;
    default: peer.conn[0].dut_ip = value[31:0];
  endcase
endfunction

// Low word register of a MAC whose high word register is addr
function automatic bit [19:0] mac_low_register(bit [19:0] addr);
  return (addr == REG_ARP_MAC_HI) ? REG_ARP_MAC_LO : REG_LOCAL_MAC_LO;
endfunction

// One write of 'value' to 'addr' issued on edge 'write_edge' beside a speculative order of session
// 0 armed three edges before the start edge aimed at. The order's frame must carry the new value,
// with checksums that hold it, exactly when its start word leaves after edge u = b - lag, where b
// is the edge of the write response. Returns the start edge relative to u. A MAC changes in both
// words: the low word is staged first, and the timed write is the one of bits 47:32 that commits
// it, so a frame carrying half of each would differ from the model in either case.
task automatic write_beside_order(int kind, bit [19:0] addr, bit [31:0] value, int lag, longint write_edge,
                                  longint start_edge, output longint relative);
  mst_wire_frame w;
  mst_strat_beat b;
  bit [47:0] old_value, new_value;
  longint u;
  old_value = header_value(kind);
  new_value = (kind == 2) ? {16'd0, value} : {old_value[47:32] ^ 16'h0001, value};
  if (kind != 2) begin
    longint entry_edge, shift;
    entry_edge = edge_count;
    axil.write_ok(mac_low_register(addr), new_value[31:0]);
    shift = edge_count + 2 - entry_edge;
    write_edge += shift;
    start_edge += shift;
  end
  pcs.tx_starts.delete();
  fork
    begin
      while (edge_count < write_edge) @(negedge clk);
      axil.write_ok(addr, (kind == 2) ? value : {16'd0, new_value[47:32]});
      peer_header(kind, new_value);
    end
    begin
      b = arm(2'd0, 0, TMPL_MIN, start_edge - 3);
      b = field(2'd0, 0, 0, 64'd7, start_edge - 2, 1'b1);
      wait_start(w);
      while (bvalid_rise_edge < write_edge) @(negedge clk);
      u = bvalid_rise_edge - lag;
      if (w != null) begin
        relative = w.start_edge - u;
        model_header(kind, (w.start_edge >= u + 1) ? new_value : old_value);
      end
    end
  join
  wait_tag_free(2'd0);
  drain(100);
  model_header(kind, new_value);
endtask

// An ARP cache MAC (u = b - 2), LOCAL_MAC and LOCAL_IP (u = b), each with the order's start
// word on edge u and on u + 1. The response latency of each register is measured first with a
// write of its current value, and a case whose start lands elsewhere is tried again, up to four
// times. The rules of the whole-MAC commit follow.
task automatic test_header_after_write();
  longint latency, relative, write_edge;
  bit [31:0] value;
  bit [19:0] addresses[3];
  int lags[3];
  setup_sessions(1, 1'b1, 32'h5800_0000, 1'b0);
  addresses = '{REG_ARP_MAC_HI, REG_LOCAL_MAC_HI, REG_LOCAL_IP};
  lags = '{2, 0, 0};

  foreach (addresses[r]) begin
    bit [47:0] current;
    drain(100);
    write_edge = edge_count + 5;
    current = header_value(r);
    while (edge_count < write_edge) @(negedge clk);
    axil.write_ok(addresses[r], (r == 2) ? current[31:0] : {16'd0, current[47:32]});
    latency = bvalid_rise_edge - write_edge;
    $display("register %05h: write response %0d edges after the write is issued", addresses[r], latency);
    value = (r == 2) ? 32'h0a00_0100 : 32'h0000_0100;
    for (int offset = 0; offset < 2; offset++) begin
      bit hit;
      hit = 1'b0;
      for (int attempt = 0; attempt < 4 && !hit; attempt++) begin
        write_edge = edge_count + 20;
        value++;
        write_beside_order(r, addresses[r], value, lags[r], write_edge, write_edge + latency - lags[r] + offset,
                           relative);
        hit = relative == offset;
        $display("register %05h: start word on u + %0d, aimed at u + %0d", addresses[r], relative, offset);
      end
      if (!hit) tb_error($sformatf("register %05h: no order started on edge u + %0d", addresses[r], offset));
    end
  end
  mac_commit_rules();
endtask

// WHOLE-MAC COMMIT

task automatic mac_registers_check(bit [19:0] low, bit [19:0] high, bit [47:0] expected, string what);
  bit [31:0] lo_word, hi_word;
  axil.read_ok(low, lo_word);
  axil.read_ok(high, hi_word);
  if (lo_word != expected[31:0] || hi_word != {16'd0, expected[47:32]})
    tb_error($sformatf("%s: MAC registers read %04h%08h, %012h in force", what, hi_word[15:0], lo_word, expected));
endtask

// One order of session 0, whose frame the scoreboard compares with the MACs of the model
task automatic mac_order();
  mst_strat_beat last;
  wait_tag_free(2'd0);
  send_order(2'd0, 0, TMPL_MIN, last);
  wait_tag_free(2'd0);
  drain(100);
endtask

// A low word alone changes nothing and reads back the MAC in force. The next high word write commits
// the staged word. An ARP reply leaves a low word staged for its entry in place, so a later high
// word write commits the host's whole MAC over the reply's.
task automatic mac_commit_rules();
  bit [47:0] local_mac, peer_mac, moved;
  load_protocol_cases();
  drain(100);

  // the addresses of the scapy ARP reply
  local_mac = 48'h02_00_00_00_00_01;
  peer_mac = 48'h02_00_00_00_00_02;
  axil.write_ok(REG_LOCAL_IP, 32'h0a00_0001);
  model_header(2, 48'h0a00_0001);
  peer_header(2, 48'h0a00_0001);
  axil.write_ok(REG_LOCAL_MAC_LO, local_mac[31:0]);
  axil.write_ok(REG_LOCAL_MAC_HI, {16'd0, local_mac[47:32]});
  model_header(1, local_mac);
  peer_header(1, local_mac);
  axil.write_ok(REG_ARP_MAC_LO, peer_mac[31:0]);
  axil.write_ok(REG_ARP_MAC_HI, {16'd0, peer_mac[47:32]});
  model_header(0, peer_mac);
  peer_header(0, peer_mac);
  mac_order();

  // staged low words
  axil.write_ok(REG_LOCAL_MAC_LO, 32'h0000_0a0a);
  axil.write_ok(REG_ARP_MAC_LO, 32'h0000_0b0b);
  mac_order();
  mac_registers_check(REG_LOCAL_MAC_LO, REG_LOCAL_MAC_HI, local_mac, "LOCAL_MAC with a staged low word");
  mac_registers_check(REG_ARP_MAC_LO, REG_ARP_MAC_HI, peer_mac, "ARP entry with a staged low word");

  // the ARP reply of the scapy case moves the peer to 02:00:00:00:77:02 and keeps 0x0b0b staged
  moved = 48'h02_00_00_00_77_02;
  pcs.send_frame(protocol_case("arp_reply_moved"));
  wait_edges(300);
  model_header(0, moved);
  peer_header(0, moved);
  mac_order();
  mac_registers_check(REG_ARP_MAC_LO, REG_ARP_MAC_HI, moved, "ARP entry after an ARP reply");
  peer_mac = {16'h0206, 32'h0000_0b0b};
  axil.write_ok(REG_ARP_MAC_HI, {16'd0, peer_mac[47:32]});
  model_header(0, peer_mac);
  peer_header(0, peer_mac);
  mac_order();
  mac_registers_check(REG_ARP_MAC_LO, REG_ARP_MAC_HI, peer_mac, "ARP entry after a high word with the low word staged before the reply");

  // the high word commits the staged 0x0a0a
  local_mac = {local_mac[47:32], 32'h0000_0a0a};
  axil.write_ok(REG_LOCAL_MAC_HI, {16'd0, local_mac[47:32]});
  model_header(1, local_mac);
  peer_header(1, local_mac);
  mac_order();
  mac_registers_check(REG_LOCAL_MAC_LO, REG_LOCAL_MAC_HI, local_mac, "LOCAL_MAC after its high word");

  arp_reply_sweeps();
endtask

// ARP REPLIES AROUND A MAC WRITE

// The scapy reply with another sender MAC, sent to the LOCAL_MAC in force
function automatic bytes_t arp_reply_with(bit [47:0] mac);
  bytes_t f;
  bit [47:0] local_mac;
  f = protocol_case("arp_reply_moved");
  local_mac = header_value(1);
  for (int i = 0; i < 6; i++) begin
    f[i] = local_mac[47-8*i-:8];
    f[6+i] = mac[47-8*i-:8];
    f[22+i] = mac[47-8*i-:8];
    f[32+i] = local_mac[47-8*i-:8];
  end
  return f;
endfunction

// Every frame that starts before until_edge must carry one of the whole MACs allowed, and the
// model takes that MAC before the frame ends, so the scoreboard checks the rest of it.
bit [47:0] mac_allowed[$];
int        mac_frames_seen;
int        mac_mixed;

task automatic mac_frame_watch(longint until_edge);
  mst_wire_frame w;
  bit [47:0] mac;
  bit known;
  while (edge_count < until_edge || pcs.tx_starts.size() > 0) begin
    if (pcs.tx_starts.size() > 0) begin
      w = pcs.tx_starts.pop_front();
      while (w.data.size() < 6) @(negedge clk);
      for (int i = 0; i < 6; i++) mac[47-8*i-:8] = w.data[i];
      known = 1'b0;
      foreach (mac_allowed[i]) if (mac_allowed[i] == mac) known = 1'b1;
      mac_frames_seen++;
      if (known) begin
        model_header(0, mac);
        peer_header(0, mac);
      end else begin
        mac_mixed++;
        tb_error($sformatf("frame started on edge %0d carries peer MAC %012h, which is no whole MAC", w.start_edge, mac));
      end
    end else @(negedge clk);
  end
endtask

// Orders every few edges until until_edge
task automatic mac_order_stream(longint until_edge);
  mst_strat_beat last;
  int k;
  k = 0;
  while (edge_count < until_edge) begin
    wait_tag_free(2'(k % 4));
    send_order(2'(k % 4), 0, TMPL_MIN, last);
    k++;
    wait_edges(4);
  end
  for (int t = 0; t < 4; t++) wait_tag_free(2'(t));
endtask

// Edges from sending an ARP reply to the first register read that returns its MAC
task automatic arp_reply_delay(bit [47:0] mac, output longint delay);
  bit [31:0] value;
  longint sent;
  sent = edge_count;
  pcs.send_frame(arp_reply_with(mac));
  delay = -1;
  repeat (200) begin
    axil.read_ok(REG_ARP_MAC_LO, value);
    if (value == mac[31:0]) begin
      delay = edge_count - sent;
      break;
    end
  end
  if (delay < 0) tb_error("ARP reply never reached the cache");
  drain(100);
  model_header(0, mac);
  peer_header(0, mac);
endtask

// One trial: the host writes a new MAC for the ARP entry, low word at write_edge and high word at
// write_edge + high_after, with a reply of another MAC sent on reply_edge. Orders stream through
// both writes. Returns the MAC in force at the end.
task automatic arp_reply_trial(bit [47:0] host_mac, bit [47:0] reply_mac, longint write_edge, longint high_after,
                               longint reply_edge, output bit [47:0] final_mac);
  bit [47:0] old_mac;
  bit [31:0] low, high;
  longint until_edge;
  old_mac = header_value(0);
  mac_allowed = '{old_mac, reply_mac, host_mac};
  until_edge = write_edge + high_after + 300;
  pcs.tx_starts.delete();
  fork
    mac_frame_watch(until_edge + 100);
    mac_order_stream(until_edge);
    begin
      while (edge_count < reply_edge) @(negedge clk);
      pcs.send_frame(arp_reply_with(reply_mac));
    end
    begin
      while (edge_count < write_edge) @(negedge clk);
      axil.write_ok(REG_ARP_MAC_LO, host_mac[31:0]);
      while (edge_count < write_edge + high_after) @(negedge clk);
      axil.write_ok(REG_ARP_MAC_HI, {16'd0, host_mac[47:32]});
    end
  join
  drain(100);
  axil.read_ok(REG_ARP_MAC_LO, low);
  axil.read_ok(REG_ARP_MAC_HI, high);
  final_mac = {high[15:0], low};
  if (final_mac != host_mac && final_mac != reply_mac)
    tb_error($sformatf("ARP entry reads %012h after host MAC %012h and reply MAC %012h", final_mac, host_mac, reply_mac));
  model_header(0, final_mac);
  peer_header(0, final_mac);
  mac_order();
endtask

// A reply swept across the high word write gives the host's MAC while it lands before the commit
// edge and the reply's from that edge on, since the reply wins on a shared edge, so the outcome
// changes once. That offset puts a reply on the edge of a write, and the replies of the second
// sweep land from the low word's edge to the edge before the high word's. Each of those leaves the
// staged word alone, so the high word commits the host's whole MAC.
task automatic arp_reply_sweeps();
  localparam int HIGH_AFTER = 150;
  longint delay, latency, write_edge, lag;
  bit [47:0] host_mac, reply_mac, final_mac;
  int switches, switch_offset, offsets[$];
  bit last_reply;

  // ARP reply delay and register write latency, a first guess of the offset
  arp_reply_delay(48'h02_00_00_00_5a_5a, delay);
  write_edge = edge_count + 5;
  while (edge_count < write_edge) @(negedge clk);
  axil.write_ok(REG_ARP_MAC_HI, 32'h0000_0200);
  latency = bvalid_rise_edge - write_edge;
  drain(100);
  model_header(0, 48'h02_00_00_00_5a_5a);
  peer_header(0, 48'h02_00_00_00_5a_5a);
  lag = latency - 2 - delay;
  $display("ARP reply seen by a read %0d edges after it is sent, register write answered %0d edges after it is issued",
           delay, latency);

  // across the high word
  switches = 0;
  switch_offset = 0;
  last_reply = 1'b0;
  for (int offset = -32; offset <= 12; offset++) begin
    host_mac = {16'h0600 + 16'(offset + 100), 32'h0c0d_0000 + 32'(offset + 100)};
    reply_mac = {16'h0800 + 16'(offset + 100), 32'h7800_0000 + 32'(offset + 100)};
    write_edge = edge_count + 200;
    arp_reply_trial(host_mac, reply_mac, write_edge, HIGH_AFTER, write_edge + HIGH_AFTER + lag + offset, final_mac);
    if ((final_mac == reply_mac) != last_reply) begin
      switches++;
      switch_offset = offset;
    end
    last_reply = final_mac == reply_mac;
  end
  if (switches != 1 || !last_reply || switch_offset == -32)
    tb_error($sformatf("across the high word write the outcome changed %0d times, last at offset %0d, and ends with the %s MAC",
                       switches, switch_offset, last_reply ? "reply's" : "host's"));
  $display("across the high word: the reply wins from offset %0d", switch_offset);

  // from the low word's edge to the edge before the high word's
  offsets = '{-3, -2, -1, 0, 1, 2, 3, 20, 75, HIGH_AFTER - 2, HIGH_AFTER - 1};
  foreach (offsets[i]) begin
    host_mac = {16'h0200 + 16'(i + 100), 32'h0a0b_0000 + 32'(i + 100)};
    reply_mac = {16'h0400 + 16'(i + 100), 32'h7700_0000 + 32'(i + 100)};
    write_edge = edge_count + 200;
    arp_reply_trial(host_mac, reply_mac, write_edge, HIGH_AFTER, write_edge + lag + switch_offset + offsets[i], final_mac);
    if (final_mac != host_mac)
      tb_error($sformatf("reply landing %0d edges from the low word's edge: ARP entry %012h, host MAC %012h expected",
                         offsets[i], final_mac, host_mac));
  end
  $display("measured: %0d frames checked for a whole MAC, %0d mixed", mac_frames_seen, mac_mixed);
endtask

// ACK DURING A RETRANSMISSION

// One order on each of sessions 0 and 1, whose ACKs the peer holds until the first RTO copy starts
// (RTO fixed at 3 ticks, so both sessions expire in the same tick and the second copy is prepared
// while the first streams). The ACKs are then released 0 to 5 edges into the first copy, so the ACK
// that covers it reaches the engine while it streams. Every copy must be sent whole and equal to
// its original, which the scoreboard and the peer check byte for byte.
task automatic test_retx_ack_race();
  localparam int ROUNDS = 12;
  localparam int ACK_WORDS = 10;   // a 64-byte ACK with preamble on the receive pins
  mst_strat_beat last;
  int hits, back_to_back;
  setup_sessions(2, 1'b0, 32'h5900_0000, 1'b0);
  host_timers(391, 1000, 3, 3, 3);
  sb.keep_frames = 1'b1;
  hits = 0;
  back_to_back = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    mst_wire_frame w;
    int sent, held, from, copies;
    longint release_edge, first_end;
    wait_tag_free(2'd0);
    wait_tag_free(2'd1);
    sent = sb.order_frames;
    from = sb.kept.size();
    peer.delay_edges = 1000000;
    send_order(2'd0, 0, TMPL_BIN, last);
    send_order(2'd1, 1, TMPL_BIN, last);
    repeat (4000) begin
      if (sb.order_frames >= sent + 2) break;
      @(negedge clk);
    end
    pcs.tx_starts.delete();
    wait_start(w, 4000);
    release_edge = edge_count + round % 6;
    held = 0;
    foreach (peer.out_queue[i]) begin
      peer.out_queue[i].release_edge = release_edge + held;
      held++;
    end
    peer.delay_edges = 20;
    drain(400, 40000);

    // copies of this round in wire order
    copies = 0;
    first_end = -1;
    for (int i = from; i < sb.kept.size(); i++) begin
      parsed_t p;
      if (sb.kept[i].status != FRAME_GOOD || sb.kept[i].start_edge < w.start_edge) continue;
      p = parse_frame(sb.kept[i].without_fcs());
      if (!p.ok || p.payload_len == 0) continue;
      copies++;
      if (copies == 1) begin
        first_end = sb.kept[i].end_edge;
        if (release_edge + ACK_WORDS < first_end) hits++;
      end else if (copies == 2 && sb.kept[i].start_edge <= first_end + 4) back_to_back++;
    end
    $display("round %0d: first copy on edges %0d to %0d, %0d copies, %0d ACKs released on edge %0d", round,
             w.start_edge, first_end, copies, held, release_edge);
  end
  $display("measured: an ACK reached the engine during the copy it covers in %0d of %0d rounds", hits, ROUNDS);
  $display("measured: the second copy followed the first directly in %0d rounds", back_to_back);
  if (hits == 0) tb_error("no ACK arrived while the retransmission it covers was on the wire");
  if (back_to_back == 0) tb_error("no second retransmission was prepared while the first streamed");
endtask

// Host segments of 1,400 bytes on sessions 0 and 1, so each RTO copy streams for about 180 edges
// and the second is prepared while the first streams. The ACKs are released as the first copy
// starts, and host segments of session 2 are submitted at once, so the DMA writes fresh payload
// into free blocks while the copy is still on the wire. A block freed before its copy ends would
// be overwritten under it.
task automatic test_retx_ack_host();
  localparam int ROUNDS = 6;
  int hits;
  host_rings_setup(6, 4, 10, DMA_TX_RING);
  sb.keep_judged = 1'b0;
  setup_sessions(3, 1'b0, 32'h5b00_0000, 1'b0);
  host_timers(391, 1000, 3, 3, 3);
  sb.keep_frames = 1'b1;
  hits = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    mst_wire_frame w;
    int sent;
    longint release_edge;
    sent = sb.host_frames;
    peer.delay_edges = 1000000;
    host_segment_submit(0, host_payload(1400, 0));
    host_segment_submit(1, host_payload(1400, 1));
    repeat (8000) begin
      if (sb.host_frames >= sent + 2) break;
      @(negedge clk);
    end
    pcs.tx_starts.delete();
    wait_start(w, 8000);
    release_edge = edge_count + 2 * round;
    foreach (peer.out_queue[i]) peer.out_queue[i].release_edge = release_edge + i;
    peer.delay_edges = 20;
    for (int k = 0; k < 4; k++) host_segment_submit(2, host_payload(200 + 100 * k, 2));
    drain(400, 40000);
    if (w != null && w.end_edge > release_edge + 10) hits++;
    $display("round %0d: copy on the wire on edges %0d to %0d, ACKs released on edge %0d", round,
             (w != null) ? w.start_edge : -1, (w != null) ? w.end_edge : -1, release_edge);
  end
  wait_tx_consumed();
  drain();
  host_final_check();
  $display("measured: the ACK reached the engine during the copy in %0d of %0d rounds", hits, ROUNDS);
  if (hits == 0) tb_error("no ACK arrived while the retransmission it covers was on the wire");
endtask

// ORDER EVENT FLOOD

// Every entry of the stopped buffer against a distinct model event. The interface bounds no delay
// from an order event to its timestamp, and under a flood the event queue holds events back, so
// an order event may be stamped on its edge or later. First-word and last-word entries must be
// exact. Every model event before the trigger entry must be in the buffer.
task automatic flood_trace_check(string name);
  bit [31:0] status, write_index, fill, drops, word;
  trace_event_t model[$], entries[$];
  bit used[$];
  int oldest, strays, missing, trigger;
  longint worst_lag;
  drain(100);
  axil.read_ok(TRC_STATUS, status);
  axil.read_ok(TRC_WRITE_INDEX, write_index);
  axil.read_ok(TRC_FILL, fill);
  axil.read_ok(TRC_DROPS, drops);
  if (status[2:0] != 3'b110) tb_error($sformatf("trace %s: status %b, done expected", name, status[2:0]));
  if (drops != 0) tb_error($sformatf("trace %s: %0d events dropped", name, drops));
  if (fill == 0 || fill >= TRACE_DEPTH) begin
    tb_error($sformatf("trace %s: fill %0d, the flood must fit the buffer", name, fill));
    return;
  end

  oldest = (write_index - fill) & (TRACE_DEPTH - 1);
  axil.write_ok(TRC_READ_INDEX, oldest);
  for (int i = 0; i < fill; i++) begin
    bit [127:0] entry;
    for (int w = 0; w < 4; w++) begin
      axil.read_ok(TRC_DATA0 + 20'(4 * w), word);
      entry[32*w+:32] = word;
    end
    entries.push_back(entry_event(entry));
  end

  model_events(model);
  foreach (model[k]) used.push_back(1'b0);
  strays = 0;
  worst_lag = 0;
  trigger = -1;
  foreach (entries[i]) begin
    int found;
    found = -1;
    foreach (model[k]) begin
      trace_event_t m;
      m = model[k];
      if (used[k] || m.kind != entries[i].kind || m.session != entries[i].session) continue;
      if (m.order_fields && (m.tag != entries[i].tag || m.order_id != entries[i].order_id)) continue;
      if (m.kind <= TRC_REJECT && m.status != entries[i].status) continue;
      if ((m.kind == TRC_FIRST_WORD || m.kind == TRC_LAST_WORD) && m.data != entries[i].data) continue;
      if (m.exact ? entries[i].at != m.at : entries[i].at < m.at) continue;
      found = k;
      break;
    end
    if (found < 0) begin
      strays++;
      if (strays <= 10) tb_error($sformatf("trace %s: entry %0d (%s) is no model event", name, i, event_text(entries[i])));
      continue;
    end
    used[found] = 1'b1;
    if (entries[i].at - model[found].at > worst_lag) worst_lag = entries[i].at - model[found].at;
    if (trigger < 0 && entries[i].kind == TRC_LATE_MISS) trigger = i;
  end

  missing = 0;
  if (trigger < 0) tb_error($sformatf("trace %s: no late-miss entry", name));
  else
    foreach (model[k])
      if (!used[k] && model[k].at < entries[trigger].at) begin
        missing++;
        if (missing <= 10) tb_error($sformatf("trace %s: model event %s is not in the buffer", name, event_text(model[k])));
      end
  $display("trace %s: %0d entries, %0d no model event, %0d model events missing, stamped up to %0d edges after the event",
           name, entries.size(), strays, missing, worst_lag);
endtask

// Order records on the event ring against the model. The ring holds 256 records and the test
// makes fewer, so the DMA may drop none after the ring was enabled. Records made faster than the
// ring writes them may be dropped by the instrumentation, but each such loss must be counted.
task automatic flood_record_check(input bit [31:0] drops_before, output int checked);
  bit [31:0] produced, ring_drops, record_drops;
  bit seen[int];
  int missing;
  checked = 0;
  drain(200);
  axil.read_ok(REG_EVENT_PROD, produced);
  axil.read_ok(MST_REG_DMA + 20'h008, ring_drops);
  axil.read_ok(INS_RECORD_DROPS, record_drops);
  $display("event ring: producer index %0d, %0d records dropped by the DMA, %0d order records dropped", produced,
           ring_drops, record_drops);
  if (ring_drops != drops_before)
    tb_error($sformatf("DMA dropped %0d records with the ring holding %0d of 256", ring_drops - drops_before, produced));
  for (int i = 0; i < produced && i < 256; i++) begin
    longint unsigned at;
    int id;
    order_record_t r;
    at = EVENT_RING_BASE + 32 * i;
    if (host_mem.peek(at) != ORDER_RECORD) continue;
    id = int'(mem_le(at + 4, 2));
    if (!sb.instr.records.exists(id)) begin
      tb_error($sformatf("event record %0d is for order %0d, which the model does not know", i, id));
      continue;
    end
    r = sb.instr.records[id];
    seen[id] = 1'b1;
    checked++;
    if (host_mem.peek(at + 1) != r.session || host_mem.peek(at + 2) != r.status || host_mem.peek(at + 3) != r.tmpl ||
        mem_le(at + 8, 8) != r.arm_ts || mem_le(at + 16, 8) != r.first_ts || mem_le(at + 24, 8) != r.last_ts)
      tb_error($sformatf("order %0d record differs from the model (arm %0d first %0d last %0d, model %0d %0d %0d)", id,
                         mem_le(at + 8, 8), mem_le(at + 16, 8), mem_le(at + 24, 8), r.arm_ts, r.first_ts, r.last_ts));
  end
  missing = 0;
  foreach (sb.instr.records[id]) if (!seen.exists(id)) missing++;
  if (missing != record_drops)
    tb_error($sformatf("%0d orders have no record, %0d order records counted as dropped", missing, record_drops));
endtask

// One ARM every other edge on all four tags: with commit, with abort, on a busy tag, on a closed
// session and on an invalid template. Template 6 has no late field, so a commit can ride on the
// ARM and no beat draws PROTOCOL. The trace buffer records from a restart and triggers on a
// late-field miss after the flood, 4,000 entries deep, so it holds every event of the flood. Every
// entry, every order record on the event ring (one per ARM, rejected ones included, unless counted
// as dropped) and every counter must equal the model, and no event may be dropped.
task automatic test_order_event_flood();
  localparam int ARMS = 160;
  localparam int TMPL_BARE = 6;
  trace_cfg_t c;
  mst_strat_beat b;
  longint base;
  int checked;
  bit [31:0] drops_before;
  setup_sessions(2, 1'b1, 32'h5a00_0000, 1'b0, 64'b10);
  for (int s = 0; s < 2; s++) template_must_load(s, TMPL_BARE, order_template(24));
  event_ring_setup();
  // state records of the opens found the ring disabled
  axil.read_ok(MST_REG_DMA + 20'h008, drops_before);
  c = trace_config(4000, 5'b00001);
  c.mask = 16'h1 << TRC_LATE_MISS;
  trace_start(c);

  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  base = edge_count + 6;
  for (int k = 0; k < ARMS; k++) begin
    longint at;
    bit [1:0] tag;
    at = base + 2 * k;
    tag = 2'(k % 4);
    case (k % 5)
      0: b = arm(tag, 0, TMPL_BARE, at, 1'b1);
      1: b = beat(MST_OP_ARM, tag, k % 2, TMPL_BARE, 0, 64'd0, 1'b0, 1'b1, at);
      2: b = arm(tag, 9, TMPL_BARE, at, 1'b1);
      3: b = arm(tag, k % 2, 7, at, 1'b1);
      default: b = arm(tag, 1, TMPL_BARE, at, 1'b1);
    endcase
  end
  strat.wait_accepted(b, 4000);
  drain(200);

  missed_order(2'd2, 0);
  order_stream(0, TMPL_MIN, 30, 14);
  trace_wait_done(40000);
  flood_trace_check("order event flood");

  flood_record_check(drops_before, checked);
  $display("%0d order records checked, %0d strategy beats accepted after their aimed edge", checked, strat.late_beats);
  if (INSTR_EN != 0 && checked == 0) tb_error("no order record reached the event ring");
  check_counters(2, "end of test");
endtask

// ACK AND ORDER OF ONE SESSION

// Terminates on the receive pins, by the edge that loaded their word
bit     rx_term_watch;
longint rx_term_edges[$];

always @(negedge clk)
  if (rx_term_watch)
    for (int lane = 0; lane < 8; lane++)
      if (mii_rx_ctrl[lane] && mii_rx_data[8*lane+:8] == 8'hfd) rx_term_edges.push_back(edge_count);

typedef struct {
  int offset;   // ARM of session 1, from the last word of the second segment
  bit host;     // a host segment of session 0 holds the link across the ACK
  int orders;   // orders of session 1, the second armed two edges after the first
  int abort;    // abort of the speculative order of session 0 between them, from the last word
} ack_round_t;

localparam int RACE_TMPL = 6;         // 6 bytes without late fields, commit on the ARM
localparam int RACE_FILL_TMPL = 7;    // 64 bytes without late fields, for the order of session 0
localparam int RACE_FIRST = -16;
localparam int RACE_LAST = 200;
localparam int RACE_HOST_LEN = 1400;
localparam int RACE_NO_ABORT = -1000;

// Session 1 gets two 16-byte segments back to back, the second of which asks for an immediate ACK,
// and orders of session 1 are armed from 'offset' edges after the second one's last word on the
// receive pins. A 1,400-byte host segment of session 0 that starts as the segments are queued keeps
// the pure ACK prepared and waiting for the link until about 150 edges after the last word.
// With two orders, a speculative order of session 0 armed between them keeps the link from the
// pure ACK after the first, which carries the ACK, and where its abort cuts it sets when the second
// starts against the withdrawal of the ACK request. The last word's edge is returned, counted from
// the edge on which the segments were queued.
task automatic ack_order_round(ack_round_t k, int lag, bit speculative, output int measured, output int pure_acks);
  mst_peer_conn c;
  bytes_t first, second;
  bit [31:0] ack_before, ack_first, ack_second;
  longint t0, arm_edge;
  int from, taken, orders, carried_new;
  mst_strat_beat b;
  string what, line;

  c = peer.conn[1];
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  drain(100);
  from = sb.kept.size();
  ack_before = c.snd_nxt;
  for (int i = 0; i < 16; i++) begin
    first.push_back(8'(k.offset * 3 + i));
    second.push_back(8'(k.abort * 5 + 8'h80 + i));
  end
  foreach (first[i]) rx_sent[1].push_back(first[i]);
  foreach (second[i]) rx_sent[1].push_back(second[i]);

  // The segments go to the PCS together, so the second follows the first at the minimum gap. With
  // the host segment they go as its start word leaves.
  rx_term_edges.delete();
  if (k.host) begin
    mst_wire_frame w;
    pcs.tx_starts.delete();
    host_segment_submit(0, host_payload(RACE_HOST_LEN, 0));
    wait_start(w, 4000);
  end else @(negedge clk);
  rx_term_watch = 1'b1;
  t0 = edge_count;
  pcs.send_frame(peer_segment_frame(1, first));
  c.snd_nxt += 16;
  ack_first = c.snd_nxt;
  pcs.send_frame(peer_segment_frame(1, second));
  c.snd_nxt += 16;
  ack_second = c.snd_nxt;

  // orders on the aimed edge and the edges after it, the abort where aimed
  if (k.orders > 0) begin
    arm_edge = t0 + lag + k.offset;
    b = arm(2'd0, 1, RACE_TMPL, arm_edge, !speculative);
    if (k.abort != RACE_NO_ABORT) b = arm(2'd1, 0, RACE_FILL_TMPL, arm_edge + 1);
    if (k.orders > 1) b = arm(2'd2, 1, RACE_TMPL, arm_edge + 2, !speculative);
    if (speculative) b = ctrl(2'd0, 1, 1'b1, 1'b0, arm_edge + 3);
    if (speculative && k.orders > 1) b = ctrl(2'd2, 1, 1'b1, 1'b0, arm_edge + 4);
    if (k.abort != RACE_NO_ABORT) b = ctrl(2'd1, 0, 1'b0, 1'b1, t0 + lag + k.abort);
  end
  while (rx_term_edges.size() < 2 && edge_count < t0 + 400) @(negedge clk);
  measured = (rx_term_edges.size() >= 2) ? int'(rx_term_edges[1] - t0) : -1;
  rx_term_watch = 1'b0;
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  drain(200);

  // frames of this round, with the ACK that each frame of session 1 carries
  what = $sformatf("offset %0d, host %0d, orders %0d, abort %0d", k.offset, k.host, k.orders, k.abort);
  if (k.orders > 0 && measured != lag)
    tb_error($sformatf("%s: second segment ended %0d edges after it was queued, %0d aimed at", what, measured, lag));
  orders = 0;
  pure_acks = 0;
  carried_new = 0;
  line = "";
  for (int i = from; i < sb.kept.size(); i++) begin
    parsed_t p;
    if (sb.kept[i].status != FRAME_GOOD) begin
      line = {line, $sformatf(" bad@%0d", sb.kept[i].start_edge - (t0 + measured))};
      continue;
    end
    p = parse_frame(sb.kept[i].without_fcs());
    if (!p.ok) continue;
    line = {line, $sformatf(" s%0d:%0d@%0d", sb.session_of(p), p.payload_len, sb.kept[i].start_edge - (t0 + measured))};
    if (sb.session_of(p) != 1) continue;
    line = {line, (p.h.ack == ack_second) ? "/new" : (p.h.ack == ack_first) ? "/first" : "/old"};
    if (p.payload_len == sb.tmpl[1][RACE_TMPL].length()) begin
      orders++;
      if (p.h.ack != ack_before && p.h.ack != ack_first && p.h.ack != ack_second)
        tb_error($sformatf("%s: order frame carries ACK %08h, the segments end at %08h and %08h", what, p.h.ack,
                           ack_first, ack_second));
    end else if (p.payload_len == 0 && p.h.flags == 8'h10) begin
      pure_acks++;
      if (p.h.ack != ack_second)
        tb_error($sformatf("%s: pure ACK carries %08h, the second segment ends at %08h", what, p.h.ack, ack_second));
    end else tb_error($sformatf("%s: frame of session 1 with flags %02h and %0d bytes", what, p.h.flags, p.payload_len));
    if (p.h.ack == ack_second) carried_new++;
  end
  $display("race %s: frames (session:bytes@start) from the last word on edge %0d:%s", what, t0 + measured, line);

  // every order, at most one pure ACK for one raise, and the new ACK on the wire
  if (orders != k.orders) tb_error($sformatf("%s: %0d order frames of session 1, %0d armed", what, orders, k.orders));
  if (pure_acks > 1) tb_error($sformatf("%s: %0d pure ACKs for one ACK request", what, pure_acks));
  if (carried_new == 0) tb_error($sformatf("%s: no frame carried ACK %08h", what, ack_second));
  if (c.snd_una != ack_second) tb_error($sformatf("%s: peer holds ACK %08h, %08h expected", what, c.snd_una, ack_second));
  rx_collect(1'b1, taken);
  if (taken != 2) tb_error($sformatf("%s: %0d receive entries for two segments", what, taken));
endtask

// Session 0 is speculative, and session 1 speculative with +SPECULATIVE. One order of session 1 is
// armed at every edge offset over a window from before the ACK request can rise to after the host
// segment has ended, alone and behind the host segment. Two orders of session 1 follow, back to back
// and then with the cut order of session 0 between them, whose abort is swept one edge at a time
// over its whole frame.
task automatic test_ack_order_race();
  bit speculative;
  int lag, measured, pure_acks, rounds, alone;
  speculative = $test$plusargs("SPECULATIVE");
  host_rings_setup(6, 5, 10, DMA_TX_RING | DMA_RX_RING);
  setup_sessions(2, 1'b1, 32'h5c00_0000, 1'b0, {62'd0, !speculative, 1'b0});
  for (int s = 0; s < 2; s++) expect_open_records(s);
  sb.keep_frames = 1'b1;
  for (int s = 0; s < 2; s++) template_must_load(s, RACE_TMPL, order_template(6));
  template_must_load(0, RACE_FILL_TMPL, order_template(64, 8'h61));
  axil.write_ok(REG_DELACK_TICKS, 32'd200);
  drain(200);

  // a round without an order gives the receive timing
  ack_order_round('{0, 1'b0, 0, RACE_NO_ABORT}, 0, speculative, lag, pure_acks);
  $display("second segment's last word %0d edges after it was queued, %0d pure ACK", lag, pure_acks);
  if (lag < 0) begin
    tb_error("the second segment never ended on the receive pins");
    return;
  end

  rounds = 0;
  alone = 0;
  for (int host = 0; host < 2; host++)
    for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
      ack_order_round('{offset, host[0], 1, RACE_NO_ABORT}, lag, speculative, measured, pure_acks);
      rounds++;
      if (pure_acks == 0) alone++;
    end
  for (int offset = RACE_FIRST; offset <= 48; offset++) begin
    ack_order_round('{offset, 1'b0, 2, RACE_NO_ABORT}, lag, speculative, measured, pure_acks);
    rounds++;
    if (pure_acks == 0) alone++;
  end
  for (int offset = 14; offset <= 24; offset++)
    for (int abort = offset + 4; abort <= offset + 44; abort++) begin
      ack_order_round('{offset, 1'b0, 2, abort}, lag, speculative, measured, pure_acks);
      rounds++;
      if (pure_acks == 0) alone++;
    end
  for (int offset = 0; offset <= 128; offset += 64)
    for (int abort = 140; abort <= 200; abort++) begin
      ack_order_round('{offset, 1'b1, 2, abort}, lag, speculative, measured, pure_acks);
      rounds++;
      if (pure_acks == 0) alone++;
    end
  $display("measured: orders alone carried the ACK in %0d of %0d rounds", alone, rounds);
  rx_final_check();
  wait_tx_consumed();
  host_final_check();
  check_counters(2, "end of test");
endtask

// DISPATCH
task automatic run_protocol(input string name, output bit found);
  found = 1'b1;
  case (name)
    "unmatched_rst":       fork test_unmatched_rst(); join
    "syn_rcvd_listen":     fork test_syn_rcvd_listen(); join
    "vlan_mismatch":       fork test_vlan_mismatch(); join
    "parser_verdicts":     fork test_parser_verdicts(); join
    "challenge_ack_limit": fork test_challenge_ack_limit(); join
    "rst_flood":           fork test_rst_flood(); join
    "host_mss":            fork test_host_mss(); join
    "reset_prepared_host": fork test_reset_prepared_host(); join
    "header_after_write":  fork test_header_after_write(); join
    "retx_ack_race":       fork test_retx_ack_race(); join
    "retx_ack_host":       fork test_retx_ack_host(); join
    "order_event_flood":   fork test_order_event_flood(); join
    "ack_order_race":      fork test_ack_order_race(); join
    default:               found = 1'b0;
  endcase
endtask
