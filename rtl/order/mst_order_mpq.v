// Queue that takes several entries on one edge and sends one per cycle without backpressure.
module mst_order_mpq #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 8,
    parameter integer PUSH  = 5
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [           PUSH-1:0] push_valid,
    input  wire [     PUSH*WIDTH-1:0] push_data,
    input  wire                       hold,        // the presented entry is not taken in this cycle
    output wire                       m_valid,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire                       overflow
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg out_valid_reg;
  reg [WIDTH-1:0] out_data_reg;
  reg overflow_reg;

  // WRITE SLOTS
  // Entry k goes behind the valid entries below it, and pushes past a full queue are dropped.
  reg [COUNT_W-1:0] accepted;
  reg [COUNT_W-1:0] room;
  reg dropped;
  reg [PTR_W-1:0] write_ptr[0:PUSH-1];
  reg [PUSH-1:0] write_en;
  // A held entry stays in the output register, so nothing new is read behind it.
  wire keep = out_valid_reg && hold;
  wire pop = (count_reg != {COUNT_W{1'b0}}) && !keep;
  integer k;
  always @(*) begin
    accepted = {COUNT_W{1'b0}};
    dropped  = 1'b0;
    room     = FULL - count_reg;
    for (k = 0; k < PUSH; k = k + 1) begin
      write_ptr[k] = wr_ptr_reg + accepted[PTR_W-1:0];
      write_en[k]  = 1'b0;
      if (push_valid[k]) begin
        if (accepted < room) begin
          write_en[k] = 1'b1;
          accepted    = accepted + 1'b1;
        end else begin
          dropped = 1'b1;
        end
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    for (k = 0; k < PUSH; k = k + 1) begin
      if (write_en[k]) mem_reg[write_ptr[k]] <= push_data[k*WIDTH+:WIDTH];
    end
    if (pop) out_data_reg <= mem_reg[rd_ptr_reg];
  end

  // POINTERS
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      out_valid_reg <= 1'b0;
      overflow_reg  <= 1'b0;
    end else begin
      wr_ptr_reg    <= wr_ptr_reg + accepted[PTR_W-1:0];
      rd_ptr_reg    <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, pop};
      count_reg     <= count_reg + accepted - {{(COUNT_W - 1) {1'b0}}, pop};
      out_valid_reg <= pop || keep;
      overflow_reg  <= dropped;
    end
  end

  assign m_valid  = out_valid_reg;
  assign m_data   = out_data_reg;
  assign count    = count_reg;
  assign overflow = overflow_reg;

endmodule
