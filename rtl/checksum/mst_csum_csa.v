// Multi-operand one's-complement sum by an end-around carry-save tree.
module mst_csum_csa #(
    parameter integer N     = 4,
    parameter integer WIDTH = 16
) (
    input  wire [N*WIDTH-1:0] operands,
    output wire [  WIDTH-1:0] sum
);

  // TREE SHAPE
  function automatic integer count_after(input integer count);
    begin
      count_after = (count / 3) * 2 + (count % 3);
    end
  endfunction

  function automatic integer count_at(input integer level);
    integer step;
    begin
      count_at = N;
      for (step = 0; step < level; step = step + 1) count_at = count_after(count_at);
    end
  endfunction

  function automatic integer level_count(input integer count);
    integer remaining;
    begin
      level_count = 0;
      remaining   = count;
      while (remaining > 2) begin
        remaining   = count_after(remaining);
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam integer LEVELS = level_count(N);
  localparam integer SPAN = N * WIDTH;

  // Level l of the tree occupies tree[l*SPAN +: SPAN], with unused operands tied to zero.
  /* verilator lint_off UNUSEDSIGNAL */  // the zero slots above each level's operand count are never read
  wire [(LEVELS+1)*SPAN-1:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tree[SPAN-1:0] = operands;

  // 3:2 LEVELS
  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer COUNT_IN = count_at(level);
      localparam integer GROUPS = COUNT_IN / 3;
      localparam integer LEFT = COUNT_IN % 3;
      localparam integer COUNT_OUT = 2 * GROUPS + LEFT;
      localparam integer BASE_IN = level * SPAN;
      localparam integer BASE_OUT = (level + 1) * SPAN;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_compressor
        wire [WIDTH-1:0] x = tree[BASE_IN+(3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] y = tree[BASE_IN+(3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] z = tree[BASE_IN+(3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] carry = (x & y) | (x & z) | (y & z);

        assign tree[BASE_OUT+(2*group)*WIDTH+:WIDTH]   = x ^ y ^ z;
        assign tree[BASE_OUT+(2*group+1)*WIDTH+:WIDTH] = {carry[WIDTH-2:0], carry[WIDTH-1]};
      end

      if (LEFT > 0) begin : g_pass
        assign tree[BASE_OUT+2*GROUPS*WIDTH+:LEFT*WIDTH] = tree[BASE_IN+3*GROUPS*WIDTH+:LEFT*WIDTH];
      end

      if (COUNT_OUT < N) begin : g_unused
        assign tree[BASE_OUT+COUNT_OUT*WIDTH+:(N-COUNT_OUT)*WIDTH] = {(N - COUNT_OUT) * WIDTH{1'b0}};
      end
    end
  endgenerate

  // FINAL EAC ADDER
  mst_csum_add16 #(
      .WIDTH(WIDTH)
  ) u_add (
      .a  (tree[LEVELS*SPAN+:WIDTH]),
      .b  (tree[LEVELS*SPAN+WIDTH+:WIDTH]),
      .sum(sum)
  );

endmodule
