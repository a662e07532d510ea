module mst_rx_fifo_chk #(
    parameter integer ROWS  = 512,
    parameter integer SLOTS = 32
) (
    input wire                     clk,
    input wire                     rst,
    input wire                     prs_rxf_wr_valid,
    input wire [              6:0] prs_rxf_wr_offset,
    input wire [              9:0] rxf_free_rows,
    input wire                     prs_rxf_alloc_valid,
    input wire                     rxf_slot_free,
    input wire                     prs_rxf_pub_valid,
    input wire [              4:0] prs_rxf_pub_slot,
    input wire                     eng_rxc_valid,
    input wire [              5:0] eng_rxc_handle,
    input wire                     rxf_c2h_valid,
    input wire                     rxf_c2h_ready,
    input wire [            127:0] rxf_c2h_data,
    input wire [             15:0] rxf_c2h_keep,
    input wire                     rxf_c2h_last,
    input wire [              5:0] rxf_c2h_session,
    input wire [             10:0] rxf_c2h_len,
    input wire [             31:0] rxf_c2h_seq,
    input wire [ $clog2(ROWS) : 0] wr_ptr_reg,
    input wire [ $clog2(ROWS) : 0] free_ptr_reg,
    input wire [$clog2(SLOTS) : 0] alloc_ptr_reg,
    input wire [$clog2(SLOTS) : 0] head_ptr_reg,
    input wire [        SLOTS-1:0] slot_decided_reg,
    input wire                     inflight_reg,
    input wire                     row_queue_ready,
    input wire                     head_start,
    input wire                     desc_ready
);

  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer ROW_W = $clog2(ROWS);

  wire [ ROW_W:0] rows_used = wr_ptr_reg - free_ptr_reg;
  wire [SLOT_W:0] slots_used = alloc_ptr_reg - head_ptr_reg;

  function automatic bit slot_live(input [SLOT_W:0] head, input [SLOT_W:0] alloc,
                                   input [SLOT_W-1:0] slot);
    reg [SLOT_W:0] distance;
    reg [SLOT_W:0] used;
    begin
      distance = {1'b0, slot} - {1'b0, head[SLOT_W-1:0]};
      distance = {1'b0, distance[SLOT_W-1:0]};
      used = alloc - head;
      slot_live = distance < used;
    end
  endfunction

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) rst |=> !rxf_c2h_valid);

  // OCCUPANCY
  a_rows_bounded :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rows_used <= ROWS);
  a_slots_bounded :
  assert property (@(posedge clk) disable iff ($sampled(rst)) slots_used <= SLOTS);
  a_free_rows :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rxf_free_rows == ROWS - rows_used);

  // PARSER SIDE
  a_write_in_free_space :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) prs_rxf_wr_valid |-> {3'd0, prs_rxf_wr_offset} < rxf_free_rows);
  a_alloc_with_slot :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) prs_rxf_alloc_valid |-> rxf_slot_free);
  a_publish_live_slot :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) prs_rxf_pub_valid |-> slot_live(
      head_ptr_reg, alloc_ptr_reg, prs_rxf_pub_slot
  ) && !slot_decided_reg[prs_rxf_pub_slot])
  else
    $error(
        "publish of slot %0d, head %0d alloc %0d decided %b",
        prs_rxf_pub_slot,
        head_ptr_reg,
        alloc_ptr_reg,
        slot_decided_reg
    );

  // ENGINE SIDE
  a_decide_live_slot :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) eng_rxc_valid && !eng_rxc_handle[5] |-> slot_live(
      head_ptr_reg, alloc_ptr_reg, eng_rxc_handle[SLOT_W-1:0]
  ) && !slot_decided_reg[eng_rxc_handle[SLOT_W-1:0]]);

  // INTERNAL QUEUES NEVER REFUSE
  a_row_queue :
  assert property (@(posedge clk) disable iff ($sampled(rst)) inflight_reg |-> row_queue_ready);
  a_desc_queue :
  assert property (@(posedge clk) disable iff ($sampled(rst)) head_start |-> desc_ready);

  // C2H HANDSHAKE
  a_c2h_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) rxf_c2h_valid && !rxf_c2h_ready |=> rxf_c2h_valid && $stable(
      {rxf_c2h_data, rxf_c2h_keep, rxf_c2h_last, rxf_c2h_session, rxf_c2h_len, rxf_c2h_seq}
  ));
  a_c2h_keep_shape :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) rxf_c2h_valid |-> rxf_c2h_keep[0] && ((rxf_c2h_keep & (rxf_c2h_keep + 16'd1)) == 16'd0) &&
      (rxf_c2h_last || rxf_c2h_keep == 16'hffff));

endmodule

bind mst_rx_fifo mst_rx_fifo_chk #(
    .ROWS (ROWS),
    .SLOTS(SLOTS)
) u_chk (.*);
