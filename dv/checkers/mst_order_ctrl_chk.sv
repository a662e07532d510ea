// Strategy port, start and status assertions for mst_order_ctrl.
module mst_order_ctrl_chk (
    input wire       clk,
    input wire       rst,
    input wire       s_strat_valid,
    input wire       s_strat_ready,
    input wire [1:0] s_strat_op,
    input wire       m_strat_status_valid,
    input wire [3:0] m_strat_status_code,
    input wire       ord_meta_rd_en,
    input wire [3:0] ord_tmpl_busy,
    input wire       ord_rsv_req,
    input wire [1:0] ord_rsv_count,
    input wire       ord_rsv_release,
    input wire [3:0] ord_rsv_release_count,
    input wire       sch_order_ok,
    input wire       ord_start,
    input wire [1:0] ord_start_tag,
    input wire       ord_fld_wr,
    input wire [1:0] ord_fld_tag,
    input wire       ord_open_valid,
    input wire [1:0] ord_open_tag,
    input wire       pt_done_valid,
    input wire [1:0] pt_done_tag,
    input wire [3:0] status_count,
    input wire       status_overflow
);

  localparam [1:0] OP_ARM = 2'd0;
  localparam [1:0] OP_CTRL = 2'd2;

  // STRATEGY PORT
  a_not_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_strat_ready);
  a_ready_rule :
  assert property (@(posedge clk) disable iff (rst) s_strat_ready == (status_count <= 4'd3));
  a_known_op :
  assert property (@(posedge clk) disable iff (rst) s_strat_valid && s_strat_ready |-> s_strat_op <= OP_CTRL);

  // STATUS QUEUE
  a_no_status_overflow :
  assert property (@(posedge clk) disable iff (rst) !status_overflow);
  a_status_count :
  assert property (@(posedge clk) disable iff (rst) status_count <= 4'd8);
  a_status_code :
  assert property (@(posedge clk) disable iff (rst)
      m_strat_status_valid |-> m_strat_status_code <= 4'd4 ||
      (m_strat_status_code >= 4'd8 && m_strat_status_code <= 4'd13));

  // METADATA AND BLOCKS
  a_meta_read_on_arm :
  assert property (@(posedge clk) disable iff (rst)
      ord_meta_rd_en |-> s_strat_valid && s_strat_ready && s_strat_op == OP_ARM);
  a_open_after_arm :
  assert property (@(posedge clk) disable iff (rst) ord_open_valid |-> $past(ord_meta_rd_en));
  a_open_slot_busy :
  assert property (@(posedge clk) disable iff (rst) ord_open_valid |-> ord_tmpl_busy[ord_open_tag]);
  a_block_count :
  assert property (@(posedge clk) disable iff (rst)
      ord_rsv_req |-> ord_rsv_count == 2'd1 || ord_rsv_count == 2'd2);
  a_release_count :
  assert property (@(posedge clk) disable iff (rst)
      ord_rsv_release |-> ord_rsv_release_count != 4'd0 && ord_rsv_release_count <= 4'd8);

  // START
  a_start_pulse :
  assert property (@(posedge clk) disable iff (rst) ord_start |=> !ord_start);
  a_start_after_ok :
  assert property (@(posedge clk) disable iff (rst) ord_start |-> $past(sch_order_ok));
  a_start_slot_busy :
  assert property (@(posedge clk) disable iff (rst) ord_start |-> ord_tmpl_busy[ord_start_tag]);

  // PATCHER HANDOVER
  a_field_for_live_slot :
  assert property (@(posedge clk) disable iff (rst)
      ord_fld_wr |-> ord_tmpl_busy[ord_fld_tag] || (ord_open_valid && ord_open_tag == ord_fld_tag));
  a_done_for_live_slot :
  assert property (@(posedge clk) disable iff (rst) pt_done_valid |-> ord_tmpl_busy[pt_done_tag]);

endmodule

bind mst_order_ctrl mst_order_ctrl_chk u_chk (
    .clk                  (clk),
    .rst                  (rst),
    .s_strat_valid        (s_strat_valid),
    .s_strat_ready        (s_strat_ready),
    .s_strat_op           (s_strat_op),
    .m_strat_status_valid (m_strat_status_valid),
    .m_strat_status_code  (m_strat_status_code),
    .ord_meta_rd_en       (ord_meta_rd_en),
    .ord_tmpl_busy        (ord_tmpl_busy),
    .ord_rsv_req          (ord_rsv_req),
    .ord_rsv_count        (ord_rsv_count),
    .ord_rsv_release      (ord_rsv_release),
    .ord_rsv_release_count(ord_rsv_release_count),
    .sch_order_ok         (sch_order_ok),
    .ord_start            (ord_start),
    .ord_start_tag        (ord_start_tag),
    .ord_fld_wr           (ord_fld_wr),
    .ord_fld_tag          (ord_fld_tag),
    .ord_open_valid       (ord_open_valid),
    .ord_open_tag         (ord_open_tag),
    .pt_done_valid        (pt_done_valid),
    .pt_done_tag          (pt_done_tag),
    .status_count         (status_count),
    .status_overflow      (status_overflow)
);
