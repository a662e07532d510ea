// Queue ownership and limit assertions for mst_rst_reply.
module mst_rst_reply_chk (
    input wire        clk,
    input wire        rst,
    input wire        rsp_pending,
    input wire        sch_rsp_take,
    input wire        bld_rsp_done,
    input wire        head_valid,
    input wire        taken_reg,
    input wire        built_valid_reg,
    input wire        push,
    input wire [15:0] cfg_rst_limit,
    input wire [31:0] rsp_seq,
    input wire [31:0] rsp_ack,
    input wire [ 7:0] rsp_flags,
    input wire [31:0] rsp_ip,
    input wire [15:0] rsp_peer_port,
    input wire        prs_rsp_valid,
    input wire        eng_rsp_valid,
    input wire        eng_wait_valid_reg,
    input wire        eng_wait_take
);

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) rst |=> !rsp_pending && !taken_reg);

  // HEAD OWNERSHIP
  a_take_pending :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_rsp_take |-> rsp_pending);
  a_done_taken :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_rsp_done |-> taken_reg);
  a_taken_head :
  assert property (@(posedge clk) disable iff ($sampled(rst)) taken_reg |-> head_valid);
  a_head_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) taken_reg && !bld_rsp_done |=> $stable(
      {rsp_seq, rsp_ack, rsp_flags, rsp_ip, rsp_peer_port}
  ));

  // REPLIES ARE RESETS
  a_reset_flags :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) head_valid |-> rsp_flags == 8'h04 || rsp_flags == 8'h14);

  // LIMIT
  a_push_built :
  assert property (@(posedge clk) disable iff ($sampled(rst)) push |-> built_valid_reg);
  // ENGINE REQUESTS
  // An engine request never finds the one before it still waiting, and the engine asks at most
  // once in two cycles.
  a_engine_kept :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) eng_rsp_valid && eng_wait_valid_reg |-> eng_wait_take);
  a_engine_spacing :
  assert property (@(posedge clk) disable iff ($sampled(rst)) eng_rsp_valid |=> !eng_rsp_valid);
  a_parser_first :
  assert property (@(posedge clk) disable iff ($sampled(rst)) prs_rsp_valid |-> !eng_wait_take);

  a_no_push_at_zero :
  assert property (@(posedge clk) disable iff ($sampled(rst)) cfg_rst_limit == 16'd0 |-> !push);

endmodule

bind mst_rst_reply mst_rst_reply_chk u_chk (.*);
