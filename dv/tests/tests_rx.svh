// RESET REPLIES, VLAN CHECK AND RECEIVE COUNTERS

// Receive counter by offset in the receive region
task automatic rx_counter(bit [11:0] offset, output bit [31:0] value);
  axil.read_ok(MST_REG_RX + {8'd0, offset}, value);
endtask

// Peer side of a connection that the engine does not hold, with the addresses of session s
task automatic peer_only(int p, int s);
  mst_session_cfg c;
  c = sb.cfg[s];
  peer.conn[p].mac = c.peer_mac;
  peer.conn[p].dut_mac = c.local_mac;
  peer.conn[p].ip = c.peer_ip;
  peer.conn[p].dut_ip = c.local_ip;
  peer.conn[p].port = 16'(7000 + p);
  peer.conn[p].dut_port = 16'd80;
  peer.conn[p].vlan_en = 1'b0;
endtask

// The oldest reset the peer holds for connection p: flags, SEQ, ACK, window and 802.1Q tag
task automatic expect_reset(int p, bit [7:0] flags, bit [31:0] seq, bit [31:0] ack, bit vlan,
                            bit [15:0] tci, string what);
  bytes_t f;
  int e, tcp;
  if (peer.conn[p].frames_in.size() == 0) begin
    tb_error($sformatf("%s: no frame to connection %0d, a reset expected", what, p));
    return;
  end
  f = peer.conn[p].frames_in.pop_front();
  e = ({f[12], f[13]} == 16'h8100) ? 16 : 12;
  tcp = e + 2 + 20;
  if ((e == 16) != vlan || (vlan && {f[14], f[15]} != tci))
    tb_error($sformatf("%s: tag %b %04h, expected %b %04h", what, e == 16, {f[14], f[15]}, vlan, tci));
  if (f[tcp+13] != flags || {f[tcp+4], f[tcp+5], f[tcp+6], f[tcp+7]} != seq ||
      {f[tcp+8], f[tcp+9], f[tcp+10], f[tcp+11]} != ack || {f[tcp+14], f[tcp+15]} != 16'd0 ||
      f[tcp+12] != 8'h50)
    tb_error($sformatf("%s: flags %02h SEQ %08h ACK %08h window %04h offset %02h, expected %02h %08h %08h 0 50",
                       what, f[tcp+13], {f[tcp+4], f[tcp+5], f[tcp+6], f[tcp+7]},
                       {f[tcp+8], f[tcp+9], f[tcp+10], f[tcp+11]}, {f[tcp+14], f[tcp+15]}, f[tcp+12],
                       flags, seq, ack));
endtask

task automatic expect_no_frame(int p, string what);
  if (peer.conn[p].frames_in.size() != 0) begin
    tb_error($sformatf("%s: %0d frames to connection %0d, none expected", what,
                       peer.conn[p].frames_in.size(), p));
    peer.conn[p].frames_in.delete();
  end
endtask

task automatic expect_counter(bit [11:0] offset, bit [31:0] expected, string what);
  bit [31:0] value;
  rx_counter(offset, value);
  if (value != expected) tb_error($sformatf("%s reads %0d, %0d expected", what, value, expected));
endtask

task automatic test_rx_replies();
  bytes_t payload;
  host_init();
  host_timers(391, 1000, 100, 50, 60000);

  // limits at their reset values
  expect_counter(12'h000, 32'd10, "CACK_LIMIT");
  expect_counter(12'h004, 32'd5_000_000, "CACK_INTERVAL");
  expect_counter(12'h008, 32'd200, "RST_LIMIT");
  expect_counter(12'h00c, 32'd1_000_000, "RST_INTERVAL");

  // session 0 untagged and session 1 tagged, both left CLOSED, connection 2 unknown to the engine
  session_setup(0, 1'b0, 1'b0, 1'b0);
  session_setup(1, 1'b1, 1'b0, 1'b0);
  peer_only(2, 0);
  for (int p = 0; p < 3; p++) peer.conn[p].scripted = 1'b1;

  // a SYN to a CLOSED session: <SEQ=0><ACK=SEG.SEQ+1><CTL=RST,ACK>
  peer.send(0, 32'h1111_0000, 32'd0, 8'h02, 16'hffff, peer.none, 1'b0, edge_count);
  wait_edges(600);
  expect_reset(0, 8'h14, 32'd0, 32'h1111_0001, 1'b0, 16'd0, "SYN to a CLOSED session");
  expect_no_frame(0, "one reset for the SYN");

  // an ACK with payload to a CLOSED tagged session: <SEQ=SEG.ACK><CTL=RST> on its VLAN
  payload = '{8'h41, 8'h42, 8'h43, 8'h44, 8'h45, 8'h46, 8'h47, 8'h48, 8'h49, 8'h4a};
  peer.send(1, 32'h2222_0000, 32'h3333_0000, 8'h18, 16'hffff, payload, 1'b0, edge_count);
  wait_edges(600);
  expect_reset(1, 8'h04, 32'h3333_0000, 32'd0, 1'b1, sb.cfg[1].vlan_tci,
               "ACK to a CLOSED tagged session");
  expect_no_frame(1, "one reset for the ACK");

  // FIN with payload and no ACK to no session: ACK=SEG.SEQ+length+1
  peer.send(2, 32'hffff_fff0, 32'd0, 8'h01, 16'hffff, payload, 1'b0, edge_count);
  wait_edges(600);
  expect_reset(2, 8'h14, 32'd0, 32'h0000_0000 + 32'hffff_fff0 + 32'd11, 1'b0, 16'd0,
               "FIN to no session");
  expect_no_frame(2, "one reset for the FIN");

  // a RST gets no reply, nor does a segment on the wrong VLAN
  peer.send(2, 32'h4444_0000, 32'd0, 8'h04, 16'd0, peer.none, 1'b0, edge_count);
  peer.conn[1].vlan_en = 1'b0;
  peer.send(1, 32'h5555_0000, 32'h6666_0000, 8'h10, 16'hffff, peer.none, 1'b0, edge_count);
  peer.conn[1].vlan_en = 1'b1;
  wait_edges(600);
  expect_no_frame(2, "RST to no session");
  expect_no_frame(1, "segment on the wrong VLAN");

  // counters so far
  expect_counter(12'h018, 32'd3, "RST_SENT");
  expect_counter(12'h01c, 32'd0, "RST_DROPPED");
  expect_counter(12'h13c, 32'd2, "RX_NO_SESSION");
  expect_counter(12'h140, 32'd1, "RX_VLAN");
  expect_counter(12'h144, 32'd2, "RX_CLOSED");
  expect_counter(12'h150, 32'd0, "RX_ACCEPTED");

  // a limit of five in a window longer than the test, three used: two of four more resets leave
  axil.write_ok(MST_REG_RX + 20'h008, 32'd5);
  for (int i = 0; i < 4; i++) begin
    peer.send(2, 32'h7000_0000 + 32'(i), 32'h8000_0000 + 32'(i), 8'h10, 16'hffff, peer.none, 1'b0,
              edge_count);
    wait_edges(300);
  end
  wait_edges(300);
  for (int i = 0; i < 2; i++)
    expect_reset(2, 8'h04, 32'h8000_0000 + 32'(i), 32'd0, 1'b0, 16'd0, "reset under the limit");
  expect_no_frame(2, "resets over the limit");
  expect_counter(12'h018, 32'd5, "RST_SENT at the limit");
  expect_counter(12'h01c, 32'd2, "RST_DROPPED at the limit");
  expect_counter(12'h13c, 32'd6, "RX_NO_SESSION at the limit");
  if (sb.reset_replies != 3)
    tb_error($sformatf("%0d resets to no session on the wire, 3 expected", sb.reset_replies));

  // A reset that waits across a write of LOCAL_IP leaves from the new address with exact sums.
  axil.write_ok(MST_REG_RX + 20'h008, 32'd100);
  axil.write_ok(REG_CONTROL, 32'd2);
  peer.send(2, 32'h9000_0000, 32'hb000_0000, 8'h10, 16'hffff, peer.none, 1'b0, edge_count);
  wait_edges(400);
  axil.write_ok(REG_LOCAL_IP, sb.cfg[0].local_ip ^ 32'h0000_0100);
  axil.write_ok(REG_CONTROL, 32'd3);
  wait_edges(400);
  begin
    bytes_t f;
    if (peer.conn[2].frames_in.size() != 0) begin
      f = peer.conn[2].frames_in[0];
      if ({f[26], f[27], f[28], f[29]} != (sb.cfg[0].local_ip ^ 32'h0000_0100))
        tb_error($sformatf("reset after a LOCAL_IP write leaves from %08h", {f[26], f[27], f[28], f[29]}));
    end
  end
  expect_reset(2, 8'h04, 32'hb000_0000, 32'd0, 1'b0, 16'd0, "reset across a LOCAL_IP write");
  expect_no_frame(2, "one reset across a LOCAL_IP write");
  axil.write_ok(REG_LOCAL_IP, sb.cfg[0].local_ip);

  // With transmit off, two resets wait and a third finds the queue full. rst then empties the
  // queue, so neither leaves, and the receive registers read their reset values from the first
  // edge after it.
  axil.write_ok(REG_CONTROL, 32'd2);
  for (int i = 0; i < 3; i++) begin
    peer.send(2, 32'h9000_0000, 32'ha000_0000 + 32'(i), 8'h10, 16'hffff, peer.none, 1'b0,
              edge_count);
    wait_edges(300);
  end
  expect_counter(12'h018, 32'd8, "RST_SENT with transmit off");
  expect_counter(12'h01c, 32'd3, "RST_DROPPED with transmit off");
  reset_core_alone(4);
  begin
    bit [31:0] limit;
    bit [1:0] resp;
    axil.read(MST_REG_RX + 20'h008, limit, resp);
    if (resp !== MST_RESP_OKAY || limit != 32'd200)
      tb_error($sformatf("RST_LIMIT on the first edge after rst: %0d, answer %b", limit, resp));
  end
  host_init();
  wait_edges(800);
  expect_no_frame(2, "resets queued before rst");
  expect_counter(12'h018, 32'd0, "RST_SENT after rst");
  expect_counter(12'h01c, 32'd0, "RST_DROPPED after rst");
  expect_counter(12'h13c, 32'd0, "RX_NO_SESSION after rst");
  expect_counter(12'h100, 32'd0, "RX_FRAMES after rst");
  if (sb.reset_replies != 4)
    tb_error($sformatf("%0d resets to no session on the wire after rst, 4 expected", sb.reset_replies));
endtask

// CHALLENGE ACK LIMIT AND SYN IN A PASSIVE SYN-RCVD

// Pure ACKs the peer holds for connection p, which are taken out
function automatic int take_acks(int p);
  int count;
  bytes_t f;
  int e, tcp;
  count = 0;
  while (peer.conn[p].frames_in.size() != 0) begin
    f = peer.conn[p].frames_in.pop_front();
    e = ({f[12], f[13]} == 16'h8100) ? 16 : 12;
    tcp = e + 2 + 20;
    if (f[tcp+13] == 8'h10) count++;
  end
  return count;
endfunction

task automatic expect_state(int s, bit [3:0] expected, string what);
  bit [3:0] state;
  session_state(s, state);
  if (state != expected) tb_error($sformatf("%s: session %0d in state %0d, %0d expected", what, s, state, expected));
endtask

task automatic test_rx_challenge();
  int acks;
  bit [31:0] seq;
  setup_sessions(1, 1'b0);
  wait_edges(400);
  peer.conn[0].scripted = 1'b1;
  peer.conn[0].frames_in.delete();

  // in-window RSTs and a SYN draw challenge ACKs, two of them under a limit of two
  axil.write_ok(MST_REG_RX + 20'h000, 32'd2);
  seq = peer.conn[0].snd_nxt;
  for (int i = 0; i < 3; i++) begin
    peer.send(0, seq + 32'd100 + 32'(i), 32'd0, 8'h04, 16'd0, peer.none, 1'b0, edge_count);
    wait_edges(400);
  end
  peer.send(0, seq, peer.conn[0].rcv_nxt, 8'h12, 16'hffff, peer.none, 1'b0, edge_count);
  wait_edges(400);
  acks = take_acks(0);
  if (acks != 2) tb_error($sformatf("%0d challenge ACKs under a limit of two, 2 expected", acks));
  expect_counter(12'h010, 32'd2, "CACK_SENT");
  expect_counter(12'h014, 32'd2, "CACK_DROPPED");
  expect_state(0, MST_STATE_ESTABLISHED, "after the challenges");

  // an ordinary ACK is not limited: a segment above the window
  peer.send(0, seq + 32'h0100_0000, peer.conn[0].rcv_nxt, 8'h10, 16'hffff, peer.none, 1'b0, edge_count);
  wait_edges(400);
  acks = take_acks(0);
  if (acks != 1) tb_error($sformatf("%0d ACKs for an out-of-window segment, 1 expected", acks));

  // the window is older than 4 ticks, so a written interval of 4 ends it on the next tick
  axil.write_ok(MST_REG_RX + 20'h004, 32'd4);
  wait_edges(6 * 391);
  peer.send(0, seq + 32'd200, 32'd0, 8'h04, 16'd0, peer.none, 1'b0, edge_count);
  wait_edges(400);
  acks = take_acks(0);
  if (acks != 1) tb_error($sformatf("%0d challenge ACKs in a new window, 1 expected", acks));
  expect_counter(12'h010, 32'd3, "CACK_SENT in a new window");
  expect_counter(12'h014, 32'd2, "CACK_DROPPED in a new window");

  // an interval of 0 restarts the window on every tick, so a limit of one grants one a tick
  axil.write_ok(MST_REG_RX + 20'h000, 32'd1);
  axil.write_ok(MST_REG_RX + 20'h004, 32'd0);
  wait_edges(500);
  for (int i = 0; i < 3; i++) begin
    peer.send(0, seq + 32'd300 + 32'(i), 32'd0, 8'h04, 16'd0, peer.none, 1'b0, edge_count);
    wait_edges(500);
  end
  acks = take_acks(0);
  if (acks != 3) tb_error($sformatf("%0d challenge ACKs a tick apart with an interval of 0, 3 expected", acks));
  expect_counter(12'h010, 32'd6, "CACK_SENT with an interval of 0");
  expect_counter(12'h014, 32'd2, "CACK_DROPPED with an interval of 0");

  // a passive open: a SYN inside the window of SYN-RCVD returns the session to LISTEN
  session_setup(1, 1'b0, 1'b0, 1'b0);
  peer.conn[1].scripted = 1'b1;
  session_command(1, MST_CMD_LISTEN, 32'd0, 1'b0);
  peer.send(1, 32'h5000_0000, 32'd0, 8'h02, 16'hffff, peer.none, 1'b1, edge_count);
  wait_edges(600);
  expect_state(1, MST_STATE_SYN_RCVD, "passive open after a SYN");
  peer.conn[1].frames_in.delete();
  peer.send(1, 32'h5000_0000, 32'd0, 8'h02, 16'hffff, peer.none, 1'b1, edge_count);
  wait_edges(600);
  expect_state(1, MST_STATE_SYN_RCVD, "retransmitted SYN");
  if (take_acks(1) != 1) tb_error("retransmitted SYN in SYN-RCVD not answered with one ACK");
  peer.send(1, 32'h5000_0001 + 32'd50, 32'd0, 8'h02, 16'hffff, peer.none, 1'b1, edge_count);
  wait_edges(600);
  expect_state(1, MST_STATE_LISTEN, "SYN inside the window of SYN-RCVD");
  if (peer.conn[1].frames_in.size() != 0) tb_error("a reply to the SYN that returned the session to LISTEN");
  peer.send(1, 32'h6000_0000, 32'd0, 8'h02, 16'hffff, peer.none, 1'b1, edge_count);
  wait_edges(600);
  expect_state(1, MST_STATE_SYN_RCVD, "LISTEN takes a new SYN");
  peer.conn[1].frames_in.delete();
  peer.conn[0].frames_in.delete();
endtask

// ERROR CHARACTERS INSIDE RECEIVED FRAMES

localparam int RX_COUNTS = 21;   // RX_FRAMES, RX_RUNT and the verdict counters from 0x100
localparam int RX_COUNT_BAD = 2;
localparam int RX_COUNT_ACCEPTED = 20;

task automatic rx_frame_counts(output bit [31:0] counts[RX_COUNTS]);
  for (int i = 0; i < RX_COUNTS; i++) rx_counter(12'h100 + 12'(4 * i), counts[i]);
endtask

// Counter moves against the model's outcome, frames and runts included
function automatic void check_rx_moves(string what, bit [31:0] first[RX_COUNTS], bit [31:0] last[RX_COUNTS],
                                       int expected[RX_COUNTS]);
  string names[RX_COUNTS] = '{"RX_FRAMES", "RX_RUNT", "RX_BAD", "RX_DMAC", "RX_ARP_REPLY", "RX_ARP_REQUEST",
      "RX_ARP_OTHER", "RX_ETYPE", "RX_IP_HDR", "RX_IP_CSUM", "RX_FRAG", "RX_PROTO", "RX_IP_DST", "RX_TCP_HDR",
      "RX_TCP_CSUM", "RX_NO_SESSION", "RX_VLAN", "RX_CLOSED", "RX_FIFO_FULL", "RX_SUM_FULL", "RX_ACCEPTED"};
  for (int i = 0; i < RX_COUNTS; i++)
    if (last[i] - first[i] != 32'(expected[i]))
      tb_error($sformatf("%s: %s moved by %0d, %0d expected", what, names[i], last[i] - first[i], expected[i]));
endfunction

// Segment of session s at the peer's SND.NXT, built but not queued, the peer's state left alone
function automatic bytes_t peer_segment_frame(int s, bytes_t payload);
  mst_peer_conn c;
  peer_out_t o;
  c = peer.conn[s];
  peer.send(s, c.snd_nxt, c.rcv_nxt, 8'h18, c.window, payload, 1'b0, edge_count);
  o = peer.out_queue.pop_back();
  return o.frame;
endfunction

typedef struct {
  int payload_len;   // -1 for a 40-byte piece of a segment, sent unpadded
  int error_at;      // frame byte sent as /E/, counted from the destination MAC
  bit lane4;
} error_char_case_t;

// One frame with an error character, then a good segment at the same SEQ that must be taken
task automatic error_char_case(int s, error_char_case_t k);
  bit [31:0] first[RX_COUNTS], last[RX_COUNTS];
  int expected[RX_COUNTS];
  bit [31:0] rcv_before, rcv_after, prod_before, prod_after;
  bytes_t payload, frame, good;
  rx_mac_outcome_t outcome;
  int length, kept_from, taken;
  string what;

  drain(100);
  for (int i = 0; i < ((k.payload_len < 0) ? 6 : k.payload_len); i++) payload.push_back(8'(8'he0 ^ i));
  frame = peer_segment_frame(s, payload);
  if (k.payload_len < 0) frame = frame[0:39];
  length = ((k.payload_len < 0 || frame.size() >= 60) ? frame.size() : 60) + 4;
  outcome = rx_mac_outcome(length, 1'b1, 1'b1);
  what = $sformatf("%0d-byte frame with /E/ at byte %0d, lane %0d", length, k.error_at, k.lane4 ? 4 : 0);

  rx_frame_counts(first);
  axil.read_ok(session_reg(s, REG_S_RCV_NXT), rcv_before);
  axil.read_ok(REG_RX_PROD, prod_before);
  kept_from = sb.kept.size();
  pcs.lane_mode = k.lane4 ? 1 : 0;
  pcs.rx_pad = k.payload_len >= 0;
  pcs.send_frame(frame, 1'b0, 1'b0, k.error_at);
  while (!pcs.rx_idle()) @(negedge clk);
  wait_edges(200);
  pcs.lane_mode = 2;
  pcs.rx_pad = 1'b1;

  // counted once, and nothing reaches the engine, the wire or the receive ring
  rx_frame_counts(last);
  foreach (expected[i]) expected[i] = 0;
  expected[0] = 1;
  if (outcome == RX_MAC_RUNT) expected[1] = 1;
  else expected[RX_COUNT_BAD] = 1;
  check_rx_moves(what, first, last, expected);
  axil.read_ok(session_reg(s, REG_S_RCV_NXT), rcv_after);
  if (rcv_after != rcv_before) tb_error($sformatf("%s: RCV.NXT moved from %08h to %08h", what, rcv_before, rcv_after));
  axil.read_ok(REG_RX_PROD, prod_after);
  if (prod_after != prod_before) tb_error($sformatf("%s: %0d receive entries written", what, prod_after - prod_before));
  if (good_frames_since(kept_from) != 0) tb_error($sformatf("%s: %0d frames sent in reply", what, good_frames_since(kept_from)));

  // the stream goes on with a good segment at the same SEQ
  for (int i = 0; i < 24; i++) good.push_back(8'(8'h30 + i));
  rx_frame_counts(first);
  peer_send(s, good);
  wait_edges(300);
  rx_frame_counts(last);
  foreach (expected[i]) expected[i] = 0;
  expected[0] = 1;
  expected[RX_COUNT_ACCEPTED] = 1;
  check_rx_moves({what, ", then a good segment"}, first, last, expected);
  axil.read_ok(session_reg(s, REG_S_RCV_NXT), rcv_after);
  if (rcv_after != rcv_before + 32'(good.size()))
    tb_error($sformatf("%s: RCV.NXT %08h after the good segment, %08h expected", what, rcv_after, rcv_before + 32'(good.size())));
  rx_collect(1'b1, taken);
  if (taken != 1) tb_error($sformatf("%s: %0d receive entries for the good segment, 1 expected", what, taken));
  wait_delayed_ack(4);
  if (peer.conn[s].snd_una != peer.conn[s].snd_nxt)
    tb_error($sformatf("%s: good segment not acknowledged, ACK %08h, data ends at %08h", what, peer.conn[s].snd_una,
                       peer.conn[s].snd_nxt));
endtask

task automatic test_rx_error_char();
  error_char_case_t cases[$];
  host_rings_setup(4, 4, 10, DMA_RX_RING);
  host_sessions(1, 1'b0, 32'h5400_0000, 1'b0);
  axil.write_ok(REG_DELACK_TICKS, 32'd4);
  sb.keep_frames = 1'b1;
  drain(200);

  // 60-byte frames, long frames with payload, then pieces of 44 bytes on the wire
  for (int lane = 0; lane < 2; lane++) begin
    cases.push_back('{6, 58, lane[0]});
    cases.push_back('{6, 30, lane[0]});
  end
  for (int lane = 0; lane < 2; lane++) begin
    cases.push_back('{300, 58, lane[0]});
    cases.push_back('{300, 30, lane[0]});
    cases.push_back('{300, 201, lane[0]});
    cases.push_back('{300, 354, lane[0]});
    cases.push_back('{1000, 1057, lane[0]});
  end
  for (int lane = 0; lane < 2; lane++) cases.push_back('{-1, 20, lane[0]});

  foreach (cases[i]) error_char_case(0, cases[i]);
  rx_final_check();
endtask

// DISPATCH
task automatic run_rx(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rx_replies":    fork test_rx_replies(); join
    "rx_challenge":  fork test_rx_challenge(); join
    "rx_error_char": fork test_rx_error_char(); join
    default:         found = 1'b0;
  endcase
endtask
