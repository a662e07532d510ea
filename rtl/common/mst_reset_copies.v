// Registered copies of a synchronous reset, one for each block that it resets.
module mst_reset_copies #(
    parameter integer COPIES = 1
) (
    input  wire              clk,
    input  wire              rst_in,
    output wire [COPIES-1:0] rst_out
);

  // The copies carry the reset, so they have none of their own. Each is kept apart so that
  // synthesis does not join them into one register, and placement puts each one beside the
  // block it drives, where the reset port alone would have to cross the die in one cycle.
  reg [COPIES-1:0] copy_reg;

  (* keep *)
  always @(posedge clk) begin
    copy_reg <= {COPIES{rst_in}};
  end

  assign rst_out = copy_reg;

endmodule
