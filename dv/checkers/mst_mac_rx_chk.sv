// Output framing assertions for mst_mac_rx.
module mst_mac_rx_chk (
    input wire        clk,
    input wire        rst,
    input wire [63:0] s_mii_rx_data,
    input wire [ 7:0] s_mii_rx_ctrl,
    input wire        mrx_valid,
    input wire [63:0] mrx_data,
    input wire [ 7:0] mrx_keep,
    input wire        mrx_first,
    input wire        mrx_last,
    input wire        mrx_bad
);

  reg in_frame;

  always @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
    end else if (mrx_valid) begin
      in_frame <= !mrx_last;
    end
  end

  // Reset is sampled in disable iff, because the condition is otherwise read
  // after the edge that raises or drops it.

  // FRAMING
  a_first_opens :
  assert property (@(posedge clk) disable iff ($sampled(rst)) mrx_valid && !in_frame |-> mrx_first);
  a_no_first_inside :
  assert property (@(posedge clk) disable iff ($sampled(rst)) mrx_valid && in_frame |-> !mrx_first);
  a_bad_with_last :
  assert property (@(posedge clk) disable iff ($sampled(rst)) mrx_bad |-> mrx_valid && mrx_last);
  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !mrx_valid);

  // KEEP
  a_keep_from_lane0 :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      mrx_valid |-> mrx_keep != 8'h00 && (mrx_keep & (mrx_keep + 8'h01)) == 8'h00);
  a_keep_full_inside :
  assert property (@(posedge clk) disable iff ($sampled(rst)) mrx_valid && !mrx_last |-> mrx_keep == 8'hff);

endmodule

bind mst_mac_rx mst_mac_rx_chk u_chk (.*);
