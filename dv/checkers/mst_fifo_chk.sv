// Handshake and occupancy assertions for mst_fifo.
module mst_fifo_chk #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       s_valid,
    input wire                       s_ready,
    input wire [          WIDTH-1:0] s_data,
    input wire                       m_valid,
    input wire                       m_ready,
    input wire [          WIDTH-1:0] m_data,
    input wire [$clog2(DEPTH+1)-1:0] count,
    input wire [$clog2(DEPTH+1)-1:0] free
);

  // Reset is sampled in disable iff, because the condition is otherwise read
  // after the edge that raises or drops it.

  // RESET
  a_no_accept_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready);
  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> !m_valid && count == 0);

  // OUTPUT HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_valid && !m_ready |=> m_valid);
  a_data_held :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_valid && !m_ready |=> $stable(m_data));

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff ($sampled(rst)) count <= DEPTH);
  a_count_free :
  assert property (@(posedge clk) disable iff ($sampled(rst)) count + free == DEPTH);
  a_ready_full :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_ready == (count != DEPTH));
  a_valid_count :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_valid |-> count != 0);
  a_count_step :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      count == $past(count) + ($past(s_valid && s_ready) ? 1 : 0) - ($past(m_valid && m_ready) ? 1 : 0)
      || $past(rst));

  // TRACKED ENTRY
  // One entry at a time is followed from push to pop, which shows order, loss and duplication.
  localparam integer TRACK_W = $clog2(DEPTH + 1);
  localparam integer FILL_LIMIT = (WIDTH * DEPTH <= 4096) ? 1 : 3;

  wire               track_push = s_valid && s_ready;
  wire               track_pop = m_valid && m_ready;
  reg                track_valid;
  reg  [TRACK_W-1:0] track_ahead;
  reg  [  WIDTH-1:0] track_data;

  always @(posedge clk) begin
    if (rst) begin
      track_valid <= 1'b0;
    end else if (!track_valid) begin
      if (track_push) begin
        track_valid <= 1'b1;
        track_data  <= s_data;
        track_ahead <= count - track_pop;
      end
    end else if (track_pop) begin
      if (track_ahead == 0) track_valid <= 1'b0;
      else track_ahead <= track_ahead - 1'b1;
    end
  end

  // Compared with === because entries can carry X from RAM rows that were never written.
  a_tracked_order :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      track_valid && track_pop && track_ahead == 0 |-> m_data === track_data);
  a_tracked_inside :
  assert property (@(posedge clk) disable iff ($sampled(rst)) track_valid |-> track_ahead < count);

  // PROGRESS
  a_valid_follows :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      count != 0 && !m_valid |-> ##[1:FILL_LIMIT] m_valid);

endmodule

bind mst_fifo mst_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (
    .*
);
