module mst_rx_parser_chk (
    input wire       clk,
    input wire       rst,
    input wire       mrx_valid,
    input wire       mrx_first,
    input wire       mrx_last,
    input wire       prs_sum_valid,
    input wire       prs_rxf_wr_valid,
    input wire [6:0] prs_rxf_wr_offset,
    input wire [9:0] rxf_free_rows,
    input wire       prs_rxf_alloc_valid,
    input wire       rxf_slot_free,
    input wire       prs_rxf_pub_valid,
    input wire       record_push,
    input wire       opt_in_ready,
    input wire       ip_acc_valid,
    input wire       tcp_acc_valid
);

  // MAC STREAM
  reg in_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
    end else if (mrx_valid) begin
      in_frame_reg <= !mrx_last;
    end
  end

  a_first_opens_frame :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) mrx_valid |-> (mrx_first == !in_frame_reg));

  // INTERNAL QUEUES
  a_option_queue :
  assert property (@(posedge clk) disable iff ($sampled(rst)) record_push |-> opt_in_ready);
  a_sums_together :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ip_acc_valid == tcp_acc_valid);

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) rst |=> !prs_sum_valid && !prs_rxf_wr_valid &&
      !prs_rxf_alloc_valid && !prs_rxf_pub_valid);

  // FIFO SPACE
  a_write_in_free_space :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) prs_rxf_wr_valid |-> {3'd0, prs_rxf_wr_offset} < rxf_free_rows);
  a_alloc_with_slot :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) prs_rxf_alloc_valid |-> rxf_slot_free);

endmodule

bind mst_rx_parser mst_rx_parser_chk u_chk (.*);
