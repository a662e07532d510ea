// Patch-point protocol and wire framing assertions for mst_mac_tx.
module mst_mac_tx_chk (
    input wire        clk,
    input wire        rst,
    input wire        s_tx_valid,
    input wire [63:0] s_tx_data,
    input wire [ 7:0] s_tx_keep,
    input wire        s_tx_first,
    input wire        s_tx_last,
    input wire        s_tx_lane4,
    input wire        s_tx_abort,
    input wire [63:0] m_mii_tx_data,
    input wire [ 7:0] m_mii_tx_ctrl,
    input wire        mtx_link_ready,
    input wire        mtx_next_lane4,
    input wire        mtx_sof_stb,
    input wire        mtx_eof_stb,
    input wire        mtx_eof_good
);

  reg in_frame;
  reg on_wire;
  reg ready_before;

  wire start = s_tx_valid && s_tx_first && !in_frame;

  // FRAME TRACKING
  always @(posedge clk) begin
    if (rst) begin
      in_frame     <= 1'b0;
      on_wire      <= 1'b0;
      ready_before <= 1'b0;
    end else begin
      ready_before <= mtx_link_ready && !(start && ready_before);
      if (start && ready_before) begin
        in_frame <= !s_tx_last && !s_tx_abort;
      end else if (in_frame && (s_tx_abort || (s_tx_valid && s_tx_last))) begin
        in_frame <= 1'b0;
      end
      if (mtx_sof_stb) begin
        on_wire <= 1'b1;
      end else if (mtx_eof_stb) begin
        on_wire <= 1'b0;
      end
    end
  end

  // Reset is sampled in disable iff, because the condition is otherwise read
  // after the edge that raises or drops it.

  // PATCH POINT
  a_no_underrun :
  assert property (@(posedge clk) disable iff ($sampled(rst)) in_frame && !s_tx_abort |-> s_tx_valid);
  // Ready announces the slot one cycle ahead, and it holds through the start cycle.
  a_start_when_ready :
  assert property (@(posedge clk) disable iff ($sampled(rst)) start |-> ready_before && mtx_link_ready);
  a_start_lane :
  assert property (@(posedge clk) disable iff ($sampled(rst)) start |-> s_tx_lane4 == mtx_next_lane4);
  a_first_starts_frame :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_tx_valid && !in_frame |-> s_tx_first);
  a_no_first_inside :
  assert property (@(posedge clk) disable iff ($sampled(rst)) in_frame && s_tx_valid |-> !s_tx_first);
  a_full_words_inside :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      in_frame && s_tx_valid && !s_tx_last && !s_tx_abort |-> s_tx_keep == 8'hff);
  a_ready_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      mtx_link_ready && !start |=> mtx_link_ready);
  a_lane_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      mtx_link_ready && !start |=> mtx_next_lane4 == $past(mtx_next_lane4));
  a_not_ready_inside :
  assert property (@(posedge clk) disable iff ($sampled(rst)) in_frame |-> !mtx_link_ready);
  a_ready_falls_after_start :
  assert property (@(posedge clk) disable iff ($sampled(rst)) start && ready_before |=> !mtx_link_ready);

  // WIRE
  a_idle_after_reset :
  assert property (@(posedge clk) rst |=> m_mii_tx_ctrl == 8'hff && m_mii_tx_data == {8{8'h07}});
  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !mtx_link_ready && !mtx_sof_stb && !mtx_eof_stb);
  a_sof_start_char :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      mtx_sof_stb |-> (m_mii_tx_ctrl[0] && m_mii_tx_data[7:0] == 8'hfb)
                   || (m_mii_tx_ctrl[4] && m_mii_tx_data[39:32] == 8'hfb));
  a_sof_off_wire :
  assert property (@(posedge clk) disable iff ($sampled(rst)) mtx_sof_stb |-> !on_wire);
  a_eof_on_wire :
  assert property (@(posedge clk) disable iff ($sampled(rst)) mtx_eof_stb |-> on_wire);
  a_good_with_eof :
  assert property (@(posedge clk) disable iff ($sampled(rst)) mtx_eof_good |-> mtx_eof_stb);

endmodule

bind mst_mac_tx mst_mac_tx_chk u_chk (.*);
