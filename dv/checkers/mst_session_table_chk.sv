// Bound assertions of the session table.
module mst_session_table_chk (
    input logic clk,
    input logic rst,
    input logic reg_req,
    input logic reg_sel_session,
    input logic reg_sel_arp,
    input logic session_reg_ack,
    input logic session_reg_err,
    input logic arp_reg_ack,
    input logic arp_reg_err,
    input logic stb_cam_wr_valid,
    input logic thr_wr_valid,
    input logic [1:0] thr_wr_sel,
    input logic [15:0] thr_wr_data,
    input logic [5:0] bld_stb_session,
    input logic [511:0] stb_hop_match,
    input logic [255:0] arp_ips,
    input logic [31:0] checked_next_hop,
    input logic [31:0] checked_peer_ip
);

  // The next-hop match bits of the session on the builder port follow the table and the
  // ARP addresses in every cycle.
  function automatic logic [7:0] hop_matches(input logic [31:0] next_hop,
                                             input logic [31:0] peer_ip,
                                             input logic [255:0] addresses);
    logic [31:0] hop = (next_hop == 32'd0) ? peer_ip : next_hop;
    for (int e = 0; e < 8; e++) hop_matches[e] = addresses[32*e+:32] == hop;
  endfunction

  a_hop_match :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    stb_hop_match[8*bld_stb_session+:8] == hop_matches(checked_next_hop, checked_peer_ip, arp_ips))
  else $error("next-hop match bits of session %0d disagree with the table", bld_stb_session);

  // Each region answers a request exactly once, on the third edge.
  a_session_answer :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reg_req && reg_sel_session |-> ##3 session_reg_ack)
  else $error("session region request not answered");

  a_arp_answer :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reg_req && reg_sel_arp |-> ##3 arp_reg_ack)
  else $error("ARP region request not answered");

  a_session_ack_owed :
  assert property (@(posedge clk) disable iff ($sampled(rst)) session_reg_ack |-> $past(
      reg_req && reg_sel_session, 3
  ))
  else $error("session region ack without a request");

  a_arp_ack_owed :
  assert property (@(posedge clk) disable iff ($sampled(rst)) arp_reg_ack |-> $past(
      reg_req && reg_sel_arp, 3
  ))
  else $error("ARP region ack without a request");

  a_err_with_ack :
  assert property (@(posedge clk) disable iff ($sampled(rst))
                   (session_reg_err |-> session_reg_ack) and (arp_reg_err |-> arp_reg_ack))
  else $error("error flag without an ack");

  a_cam_pulse :
  assert property (@(posedge clk) disable iff ($sampled(rst)) stb_cam_wr_valid |=> !stb_cam_wr_valid)
  else $error("CAM write longer than one cycle");

  // THROTTLE WRITES
  localparam logic [1:0] SEL_EN = 2'd0;
  localparam logic [1:0] SEL_BURST = 2'd1;
  localparam logic [1:0] SEL_PERIOD = 2'd2;
  localparam logic [1:0] SEL_HOST = 2'd3;

  // A throttle write leaves two edges after its request, so the throttle loads it on the edge
  // before the answer is sampled, and it is never refused.
  a_thr_write_owed :
  assert property (@(posedge clk) disable iff ($sampled(rst)) thr_wr_valid |-> $past(
      reg_req && reg_sel_session, 2
  ))
  else $error("throttle write without a session register request");

  a_thr_write_answered :
  assert property (@(posedge clk) disable iff ($sampled(rst)) thr_wr_valid |=> session_reg_ack && !session_reg_err)
  else $error("throttle write not answered OKAY on the next edge");

  a_thr_burst_range :
  assert property (@(posedge clk) disable iff ($sampled(rst))
                   thr_wr_valid && thr_wr_sel == SEL_BURST |-> thr_wr_data >= 16'd1 && thr_wr_data <= 16'd1023)
  else $error("THR_BURST write of %0d", thr_wr_data);

  a_thr_period_range :
  assert property (@(posedge clk) disable iff ($sampled(rst)) thr_wr_valid && thr_wr_sel == SEL_PERIOD |-> thr_wr_data != 16'd0)
  else $error("THR_PERIOD write of 0");

  a_thr_bit_range :
  assert property (@(posedge clk) disable iff ($sampled(rst))
                   thr_wr_valid && (thr_wr_sel == SEL_EN || thr_wr_sel == SEL_HOST) |-> thr_wr_data <= 16'd1)
  else $error("THR_EN or THR_HOST write of %0d", thr_wr_data);

  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !session_reg_ack && !arp_reg_ack && !stb_cam_wr_valid &&
                   !thr_wr_valid)
  else $error("session table output active right after reset");

endmodule

bind mst_session_table mst_session_table_chk u_chk (
    .*,
    .checked_next_hop(next_hop_mem[bld_stb_session]),
    .checked_peer_ip (peer_ip_mem[bld_stb_session])
);
