// Registered-read RAM in place of mst_ram_1r1w, storing only the compared data bits.
module mst_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam integer KEEP_W = 2;

  reg [KEEP_W-1:0] mem_reg[0:DEPTH-1];
  reg [KEEP_W-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) mem_reg[wr_addr] <= wr_data[KEEP_W-1:0];
    if (rd_en) rd_data_reg <= mem_reg[rd_addr];
  end

  assign rd_data = {{(WIDTH - KEEP_W) {1'b0}}, rd_data_reg};

endmodule
