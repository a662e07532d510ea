// Status queue that takes several entries on one edge from one of several lane sets.
module mst_order_status_queue #(
    parameter integer WIDTH = 28,
    parameter integer DEPTH = 8,
    parameter integer PUSH  = 5,
    parameter integer SETS  = 8
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [      SETS*PUSH-1:0] push_valid,  // set s in bits s*PUSH+PUSH-1:s*PUSH
    input  wire [SETS*PUSH*WIDTH-1:0] push_data,
    input  wire [   $clog2(SETS)-1:0] push_set,    // the set that is pushed, top bit latest
    output wire                       m_valid,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire                       overflow
);

  localparam integer SET_W = $clog2(SETS);
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];
  localparam integer NEXT_W = 1 + COUNT_W + PTR_W + DEPTH * WIDTH;  // drop, count, pointer, storage
  localparam integer SUMS = 1 << COUNT_W;  // every value of an accepted count

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg out_valid_reg;
  reg [WIDTH-1:0] out_data_reg;
  reg overflow_reg;

  wire pop = count_reg != {COUNT_W{1'b0}};

  // ENTRY OFFSETS AND SUMS
  // Everything that adds to the pointer or the count is done here once, ahead of the lanes.
  reg [PTR_W-1:0] offset[0:DEPTH-1];
  reg [DEPTH-1:0] writable;
  reg [SUMS*PTR_W-1:0] ptr_after;
  reg [SUMS*COUNT_W-1:0] count_after;
  reg [COUNT_W-1:0] room;
  integer entry;
  integer taken;
  always @(*) begin
    room = FULL - count_reg;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      offset[entry]   = entry[PTR_W-1:0] - wr_ptr_reg;
      writable[entry] = {1'b0, offset[entry]} < room;
    end
    for (taken = 0; taken < SUMS; taken = taken + 1) begin
      ptr_after[taken*PTR_W+:PTR_W] = wr_ptr_reg + taken[PTR_W-1:0];
      count_after[taken*COUNT_W+:COUNT_W] = count_reg + taken[COUNT_W-1:0] -
          {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  // WRITES OF EVERY LANE SET
  // Each set is written into its own next state, because push_set comes late in the cycle and
  // must only pick between finished results. The valid lanes of a set fill the entries from
  // the write pointer on, in lane order, and pushes past a full queue are dropped. An entry is
  // matched to a lane by its offset from the pointer, and the sums come from the table above,
  // so that no adder is left for synthesis to share among the sets behind the late select.
  reg [NEXT_W-1:0] set_next[0:2*SETS-2];  // the sets, then each level of the select
  reg [WIDTH-1:0] lane_entry[0:DEPTH-1];
  reg [COUNT_W-1:0] rank;
  reg [COUNT_W-1:0] accepted;
  integer set;
  integer k;
  integer bit_index;
  always @(*) begin
    for (set = 0; set < SETS; set = set + 1) begin
      rank = {COUNT_W{1'b0}};
      for (entry = 0; entry < DEPTH; entry = entry + 1) lane_entry[entry] = mem_reg[entry];
      for (k = 0; k < PUSH; k = k + 1) begin
        if (push_valid[set*PUSH+k]) begin
          for (entry = 0; entry < DEPTH; entry = entry + 1) begin
            if (writable[entry] && rank == {1'b0, offset[entry]}) begin
              lane_entry[entry] = push_data[(set*PUSH+k)*WIDTH+:WIDTH];
            end
          end
          rank = rank + 1'b1;
        end
      end
      accepted = (rank < room) ? rank : room;
      set_next[set][NEXT_W-1] = rank > room;
      for (taken = 0; taken < SUMS; taken = taken + 1) begin
        if (accepted == taken[COUNT_W-1:0]) begin
          set_next[set][DEPTH*WIDTH+PTR_W+:COUNT_W] = count_after[taken*COUNT_W+:COUNT_W];
          set_next[set][DEPTH*WIDTH+:PTR_W] = ptr_after[taken*PTR_W+:PTR_W];
        end
      end
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        set_next[set][entry*WIDTH+:WIDTH] = lane_entry[entry];
      end
    end

    // The select is taken bit by bit from the bottom, so that its top bit meets only the last
    // multiplexer. Level l starts at 2*SETS - (2*SETS >> l).
    for (bit_index = 0; bit_index < SET_W; bit_index = bit_index + 1) begin
      for (set = 0; set < (SETS >> (bit_index + 1)); set = set + 1) begin
        set_next[2*SETS-(SETS>>bit_index)+set] = push_set[bit_index] ?
            set_next[2*SETS-(2*SETS>>bit_index)+2*set+1] :
            set_next[2*SETS-(2*SETS>>bit_index)+2*set];
      end
    end
  end

  wire [NEXT_W-1:0] picked = set_next[2*SETS-2];
  wire dropped = picked[NEXT_W-1];

  // STORAGE
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      mem_reg[entry] <= picked[entry*WIDTH+:WIDTH];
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
      wr_ptr_reg    <= picked[DEPTH*WIDTH+:PTR_W];
      rd_ptr_reg    <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, pop};
      count_reg     <= picked[DEPTH*WIDTH+PTR_W+:COUNT_W];
      out_valid_reg <= pop;
      overflow_reg  <= dropped;
    end
  end

  assign m_valid  = out_valid_reg;
  assign m_data   = out_data_reg;
  assign count    = count_reg;
  assign overflow = overflow_reg;

endmodule
