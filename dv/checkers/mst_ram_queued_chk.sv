// Write queue assertions for mst_ram_queued.
module mst_ram_queued_chk #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer QUEUE = 2
) (
    input wire                     clk,
    input wire                     rst,
    input wire                     wr_en,
    input wire                     wr_ready,
    input wire                     rd_en
);

  // QUEUE
  // A unit must never offer a write to a full queue, by its access rates or by waiting.
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff ($sampled(rst)) wr_en |-> wr_ready);

  // A full queue frees an entry on the first edge without a read.
  a_queue_drains :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      !wr_ready && !rd_en && !wr_en |=> wr_ready);

  // COVER
  c_write_queued : cover property (@(posedge clk) disable iff ($sampled(rst)) wr_en && rd_en);
  c_queue_full : cover property (@(posedge clk) disable iff ($sampled(rst)) !wr_ready);

endmodule

bind mst_ram_queued mst_ram_queued_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .QUEUE(QUEUE)
) u_chk (
    .*
);
