// Stream, start and event assertions for mst_frame_builder.
module mst_frame_builder_chk (
    input wire       clk,
    input wire       rst,
    input wire       ord_start,
    input wire       sch_prep_stb,
    input wire       sch_prep_cancel,
    input wire       sch_start,
    input wire       bld_prep_idle,
    input wire       bld_prep_ready,
    input wire       prep_ready,
    input wire       bld_prep_drop,
    input wire       bld_free,
    input wire       sch_blk_valid,
    input wire       bld_blk_ready,
    input wire       bld_seg_req,
    input wire       rtb_seg_ack,
    input wire       bld_pay_start,
    input wire       rtb_pay_valid,
    input wire       bld_valid,
    input wire [7:0] bld_keep,
    input wire       bld_first,
    input wire       bld_last,
    input wire       pt_valid,
    input wire       pt_last,
    input wire       pt_abort,
    input wire       bld_txe_valid,
    input wire       drain_valid_reg,
    input wire       drain_wait_reg,
    input wire       drain_order_reg,
    input wire       drain_rsp_reg,
    input wire       run_rsp_reg,
    input wire       start_any,
    input wire       run_active_reg,
    input wire       loading,
    input wire       is_last,
    input wire       drain_end,
    input wire [5:0] ord_start_session,
    input wire [2:0] ord_start_tmpl,
    input wire [8:0] ord_start_len,
    input wire       bld_tpl_rd_en,
    input wire [11:0] bld_tpl_rd_addr
);

  // STARTS
  a_one_start :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !(ord_start && sch_start));
  a_start_when_free :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ord_start || sch_start |-> bld_free);
  a_start_prepared :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_start |-> bld_prep_ready);
  a_no_back_to_back_order :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ord_start |=> !ord_start);
  a_first_in_start_cycle :
  assert property (@(posedge clk) disable iff ($sampled(rst)) start_any |-> bld_valid && bld_first);
  a_first_only_at_start :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_first |-> start_any);

  // PREPARATION HANDSHAKE
  a_prep_when_idle :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_prep_stb |-> bld_prep_idle);
  // A cancel is decided on bld_prep_ready a cycle earlier, and the sequence hold can mask ready in
  // the cancel cycle. The frame must still be prepared there, because only that state empties the
  // builder and unpins the segment.
  a_cancel_when_ready :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      sch_prep_cancel |-> prep_ready && $past(bld_prep_ready));
  a_ack_after_request :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_seg_req |-> !rtb_seg_ack);
  a_drop_pulse :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_prep_drop |=> !bld_prep_drop);
  a_states_exclusive :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !(bld_prep_idle && bld_prep_ready));
  a_blocked_when_ready :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_blk_valid |-> bld_blk_ready);

  // PAYLOAD STREAM
  a_payload_latency :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_pay_start |-> ##4 rtb_pay_valid);

  // TEMPLATE ROWS
  reg       order_open;
  reg [8:0] order_template;
  reg [8:0] order_len;
  reg [7:0] rows_read;

  always @(posedge clk) begin
    if (rst) begin
      order_open <= 1'b0;
    end else if (ord_start) begin
      order_open     <= 1'b1;
      order_template <= {ord_start_session, ord_start_tmpl};
      order_len      <= ord_start_len;
      rows_read      <= 8'd0;
    end else if (pt_abort || bld_valid && bld_last) begin
      order_open <= 1'b0;
    end else if (bld_tpl_rd_en) begin
      rows_read[bld_tpl_rd_addr[2:0]] <= 1'b1;
    end
  end

  // Every read takes the row port from host writes, so rows that the frame does not carry
  // must not be read.
  a_row_in_order :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_tpl_rd_en |-> order_open && !pt_abort && bld_tpl_rd_addr[11:3] == order_template);
  a_row_in_payload :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_tpl_rd_en |-> {1'b0, bld_tpl_rd_addr[2:0], 5'd0} < order_len);
  a_row_once :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_tpl_rd_en |-> !rows_read[bld_tpl_rd_addr[2:0]]);

  // WORD STREAM
  a_first_only_when_valid :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_first || bld_last |-> bld_valid);
  a_keep_present :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_valid |-> bld_keep != 8'd0);
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_valid && !bld_first |-> ((bld_keep + 8'd1) & bld_keep) == 8'd0);
  a_first_keep :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_valid && bld_first |-> bld_keep == 8'hff || bld_keep == 8'hf0);
  a_no_bubble :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_valid && !bld_last && run_active_reg && !pt_abort |=> bld_valid);

  // EVENTS
  // An order frame ends one cycle after its last word, where its decision is taken. A reset
  // reply belongs to no session and reports no event.
  wire ending_reply = drain_valid_reg ? drain_rsp_reg : run_rsp_reg;

  a_event_after_end :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      (pt_valid && pt_last && !drain_order_reg || pt_abort) && (drain_valid_reg || run_active_reg)
      && !ending_reply |=> bld_txe_valid);
  a_event_after_decision :
  assert property (@(posedge clk) disable iff ($sampled(rst)) drain_wait_reg |=> bld_txe_valid);
  a_event_after_first_abort :
  assert property (@(posedge clk) disable iff ($sampled(rst)) start_any && pt_abort |=> bld_txe_valid);
  a_drain_free_at_last :
  assert property (@(posedge clk) disable iff ($sampled(rst)) loading && is_last |-> !drain_valid_reg || drain_end);

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) rst |=> !bld_valid && !bld_txe_valid && bld_prep_idle);

endmodule

bind mst_frame_builder mst_frame_builder_chk u_chk (
    .*,
    .drain_valid_reg(u_events.drain_valid_reg),
    .drain_wait_reg (u_events.drain_wait_reg),
    .drain_order_reg(u_events.drain_order_reg),
    .drain_rsp_reg  (u_events.drain_rsp_reg),
    .drain_end      (u_events.drain_end)
);
