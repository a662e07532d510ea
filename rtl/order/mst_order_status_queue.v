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
  localparam integer LANES_W = PUSH * WIDTH;
  localparam integer NEXT_W = 1 + COUNT_W + PTR_W + DEPTH * PUSH;  // drop, count, pointer, lanes

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg out_valid_reg;
  reg [WIDTH-1:0] out_data_reg;
  reg overflow_reg;

  wire pop = count_reg != {COUNT_W{1'b0}};

  // ENTRY OFFSETS AND SUMS
  // The pointer and count after every number of taken entries are decoded from the registers
  // here. The sets below use no adder or compare of their own, because synthesis would share
  // one among the sets and put it behind the late select.
  reg [PTR_W-1:0] offset;
  reg [DEPTH*DEPTH-1:0] offset_hot;  // bit e*DEPTH+o: entry e is o entries past the pointer
  reg [DEPTH-1:0] writable;
  reg [(PUSH+1)*PTR_W-1:0] ptr_after;
  reg [(PUSH+1)*COUNT_W-1:0] count_after;
  reg [PUSH:0] fits;  // bit t: t entries fit
  reg [PUSH:0] room_hot;  // bit t: exactly t entries fit
  reg [COUNT_W-1:0] room;
  reg [PTR_W-1:0] ptr_value;
  reg [COUNT_W-1:0] count_value;
  integer entry;
  integer taken;
  integer value;
  always @(*) begin
    room = FULL - count_reg;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      offset = entry[PTR_W-1:0] - wr_ptr_reg;
      writable[entry] = {1'b0, offset} < room;
      for (value = 0; value < DEPTH; value = value + 1) begin
        offset_hot[entry*DEPTH+value] = offset == value[PTR_W-1:0];
      end
    end
    ptr_after   = {(PUSH + 1) * PTR_W{1'b0}};
    count_after = {(PUSH + 1) * COUNT_W{1'b0}};
    for (taken = 0; taken <= PUSH; taken = taken + 1) begin
      fits[taken] = taken[COUNT_W-1:0] <= room;
      room_hot[taken] = taken[COUNT_W-1:0] == room;
      for (value = 0; value < DEPTH; value = value + 1) begin
        ptr_value = value[PTR_W-1:0] + taken[PTR_W-1:0];
        if (wr_ptr_reg == value[PTR_W-1:0]) ptr_after[taken*PTR_W+:PTR_W] = ptr_value;
      end
      for (value = 0; value < (1 << COUNT_W); value = value + 1) begin
        count_value = value[COUNT_W-1:0] + taken[COUNT_W-1:0] -
            {{(COUNT_W - 1) {1'b0}}, value != 0};
        if (count_reg == value[COUNT_W-1:0]) count_after[taken*COUNT_W+:COUNT_W] = count_value;
      end
    end
  end

  // WRITES OF EVERY LANE SET
  // Each set decodes its own next pointer, count and entry lanes, because push_set comes late
  // in the cycle and must only pick between finished results. The valid lanes of a set fill the
  // entries from the write pointer on, in lane order, and pushes past a full queue are dropped.
  // The lanes ahead of each one are counted as a thermometer, so that the decode is gates only.
  // The lane data go through the same select, where every bit that the sets share collapses.
  reg [NEXT_W-1:0] set_next[0:2*SETS-2];  // the sets, then each level of the select
  reg [LANES_W-1:0] set_lanes[0:2*SETS-2];
  reg [PUSH+1:0] prior;  // bit n: n or more valid lanes ahead of this one
  reg [PUSH:0] rank_hot;  // bit n: exactly n valid lanes
  reg [PUSH:0] taken_hot;
  reg [DEPTH*PUSH-1:0] entry_lane;  // bit e*PUSH+k: entry e takes lane k
  reg overflowed;
  integer set;
  integer k;
  integer bit_index;
  always @(*) begin
    for (set = 0; set < SETS; set = set + 1) begin
      prior = {{(PUSH + 1) {1'b0}}, 1'b1};
      entry_lane = {DEPTH * PUSH{1'b0}};
      for (k = 0; k < PUSH; k = k + 1) begin
        for (entry = 0; entry < DEPTH; entry = entry + 1) begin
          for (value = 0; value <= k && value < DEPTH; value = value + 1) begin
            if (push_valid[set*PUSH+k] && writable[entry] && offset_hot[entry*DEPTH+value] &&
                prior[value] && !prior[value+1]) begin
              entry_lane[entry*PUSH+k] = 1'b1;
            end
          end
        end
        if (push_valid[set*PUSH+k]) prior = {prior[PUSH:0], 1'b1};
      end

      overflowed = 1'b0;
      for (taken = 0; taken <= PUSH; taken = taken + 1) begin
        rank_hot[taken] = prior[taken] && !prior[taken+1];
        if (rank_hot[taken] && !fits[taken]) overflowed = 1'b1;
      end
      for (taken = 0; taken <= PUSH; taken = taken + 1) begin
        taken_hot[taken] = (rank_hot[taken] && fits[taken]) || (room_hot[taken] && overflowed);
      end

      set_next[set] = {NEXT_W{1'b0}};
      set_next[set][NEXT_W-1] = overflowed;
      for (taken = 0; taken <= PUSH; taken = taken + 1) begin
        if (taken_hot[taken]) begin
          set_next[set][DEPTH*PUSH+PTR_W+:COUNT_W] =
              set_next[set][DEPTH*PUSH+PTR_W+:COUNT_W] | count_after[taken*COUNT_W+:COUNT_W];
          set_next[set][DEPTH*PUSH+:PTR_W] =
              set_next[set][DEPTH*PUSH+:PTR_W] | ptr_after[taken*PTR_W+:PTR_W];
        end
      end
      set_next[set][DEPTH*PUSH-1:0] = entry_lane;
      set_lanes[set] = push_data[set*LANES_W+:LANES_W];
    end

    // The select is taken bit by bit from the bottom, so that its top bit meets only the last
    // multiplexer. Level l starts at 2*SETS - (2*SETS >> l).
    for (bit_index = 0; bit_index < SET_W; bit_index = bit_index + 1) begin
      for (set = 0; set < (SETS >> (bit_index + 1)); set = set + 1) begin
        set_next[2*SETS-(SETS>>bit_index)+set] = push_set[bit_index] ?
            set_next[2*SETS-(2*SETS>>bit_index)+2*set+1] :
            set_next[2*SETS-(2*SETS>>bit_index)+2*set];
        set_lanes[2*SETS-(SETS>>bit_index)+set] = push_set[bit_index] ?
            set_lanes[2*SETS-(2*SETS>>bit_index)+2*set+1] :
            set_lanes[2*SETS-(2*SETS>>bit_index)+2*set];
      end
    end
  end

  wire [NEXT_W-1:0] picked = set_next[2*SETS-2];
  wire dropped = picked[NEXT_W-1];

  // ENTRIES OF THE LAST TWO SETS
  // The entries are built from both inputs of the last level, and the top select bit picks
  // finished entries, because an entry's lane bits would otherwise fan out to every data bit
  // behind that late bit.
  reg [WIDTH-1:0] half_entry[0:1][0:DEPTH-1];
  reg [WIDTH-1:0] entry_next[0:DEPTH-1];
  integer half;
  always @(*) begin
    for (half = 0; half < 2; half = half + 1) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        half_entry[half][entry] =
            set_next[2*SETS-4+half][entry*PUSH+:PUSH] == {PUSH{1'b0}} ? mem_reg[entry] :
            {WIDTH{1'b0}};
        for (k = 0; k < PUSH; k = k + 1) begin
          if (set_next[2*SETS-4+half][entry*PUSH+k]) begin
            half_entry[half][entry] = half_entry[half][entry] |
                set_lanes[2*SETS-4+half][k*WIDTH+:WIDTH];
          end
        end
      end
    end
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      entry_next[entry] = push_set[SET_W-1] ? half_entry[1][entry] : half_entry[0][entry];
    end
  end

  // STORAGE
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      mem_reg[entry] <= entry_next[entry];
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
      wr_ptr_reg    <= picked[DEPTH*PUSH+:PTR_W];
      rd_ptr_reg    <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, pop};
      count_reg     <= picked[DEPTH*PUSH+PTR_W+:COUNT_W];
      out_valid_reg <= pop;
      overflow_reg  <= dropped;
    end
  end

  assign m_valid  = out_valid_reg;
  assign m_data   = out_data_reg;
  assign count    = count_reg;
  assign overflow = overflow_reg;

endmodule
