// End-around-carry parallel-prefix adder modulo 2^WIDTH-1.
module mst_csum_add16 #(
    parameter integer WIDTH = 16
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    output wire [WIDTH-1:0] sum
);

  // The carry is recirculated at every Kogge-Stone level ("Design of efficient modulo 2^n+1
  // multipliers", section 2.3, with the carry kept true for modulo 2^n-1), so each node ends
  // with the cyclic group of WIDTH bits that ends at its own position and no stage is added.
  localparam integer LEVELS = (WIDTH <= 1) ? 1 : $clog2(WIDTH);

  wire [WIDTH-1:0] generate_level [0:LEVELS];
  wire [WIDTH-1:0] propagate_level[0:LEVELS];
  wire [WIDTH-1:0] carry;

  // BIT GENERATE AND PROPAGATE
  assign generate_level[0]  = a & b;
  assign propagate_level[0] = a ^ b;

  // CYCLIC PREFIX TREE
  genvar level;
  genvar bit_index;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_node
        localparam integer PARTNER = (bit_index - (1 << level) + 2 * WIDTH) % WIDTH;
        assign generate_level[level+1][bit_index] = generate_level[level][bit_index] |
            (propagate_level[level][bit_index] & generate_level[level][PARTNER]);
        assign propagate_level[level+1][bit_index] = propagate_level[level][bit_index] &
            propagate_level[level][PARTNER];
      end
    end
  endgenerate

  // SUM
  assign carry = {generate_level[LEVELS][WIDTH-2:0], generate_level[LEVELS][WIDTH-1]};
  assign sum   = propagate_level[0] ^ carry;

endmodule
