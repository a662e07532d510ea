// Two-port RAM with one read and one write port, flops or regfile tiles.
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

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_W = 64;
  localparam integer MACRO_ADDR_W = (DEPTH > 64) ? 7 : 6;
  localparam integer MACRO_DEPTH = 1 << MACRO_ADDR_W;
  localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_W;

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops

      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros

      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [       ROW_W-1:0] wr_row;
      wire [       ROW_W-1:0] rd_row;
      reg  [       PAD_W-1:0] wr_data_pad;
      wire [  ROWS*PAD_W-1:0] tile_rd_data;
      reg  [       ROW_W-1:0] rd_row_reg;
      // Padding columns above WIDTH are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [       PAD_W-1:0] row_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */

      // ADDRESS SPLIT
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row = {ROW_W{1'b0}};
        assign rd_row = {ROW_W{1'b0}};
      end

      always @(*) begin
        wr_data_pad = {PAD_W{1'b0}};
        wr_data_pad[WIDTH-1:0] = wr_data;
      end

      // TILES
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_wr_en = wr_en && (wr_row == r[ROW_W-1:0]);
        wire row_rd_en = rd_en && (rd_row == r[ROW_W-1:0]);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (MACRO_ADDR_W == 7) begin : g_128
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (wr_data_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd_data[(r*COLS+c)*MACRO_W+:MACRO_W])
            );
          end else begin : g_64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (wr_data_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd_data[(r*COLS+c)*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // READ ROW SELECT
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      // A select over the rows that exist, so a row count that is not a power of two
      // never reads past the tiles.
      reg [PAD_W-1:0] row_pick;
      integer row;
      always @(*) begin
        row_pick = {PAD_W{1'b0}};
        for (row = 0; row < ROWS; row = row + 1) begin
          if (rd_row_reg == row[ROW_W-1:0]) begin
            row_pick = tile_rd_data[row*PAD_W+:PAD_W];
          end
        end
      end

      assign row_rd_data = row_pick;
      assign rd_data = row_rd_data[WIDTH-1:0];

    end
  endgenerate

endmodule
