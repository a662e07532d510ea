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
    input logic stb_cam_wr_valid
);

  // Each region answers a request exactly once, on the third edge.
  a_session_answer :
  assert property (@(posedge clk) disable iff (rst) reg_req && reg_sel_session |-> ##3 session_reg_ack)
  else $error("session region request not answered");

  a_arp_answer :
  assert property (@(posedge clk) disable iff (rst) reg_req && reg_sel_arp |-> ##3 arp_reg_ack)
  else $error("ARP region request not answered");

  a_session_ack_owed :
  assert property (@(posedge clk) disable iff (rst) session_reg_ack |-> $past(
      reg_req && reg_sel_session, 3
  ))
  else $error("session region ack without a request");

  a_arp_ack_owed :
  assert property (@(posedge clk) disable iff (rst) arp_reg_ack |-> $past(
      reg_req && reg_sel_arp, 3
  ))
  else $error("ARP region ack without a request");

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (rst)
                   (session_reg_err |-> session_reg_ack) and (arp_reg_err |-> arp_reg_ack))
  else $error("error flag without an ack");

  a_cam_pulse :
  assert property (@(posedge clk) disable iff (rst) stb_cam_wr_valid |=> !stb_cam_wr_valid)
  else $error("CAM write longer than one cycle");

  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !session_reg_ack && !arp_reg_ack && !stb_cam_wr_valid)
  else $error("session table output active right after reset");

endmodule

bind mst_session_table mst_session_table_chk u_chk (.*);
