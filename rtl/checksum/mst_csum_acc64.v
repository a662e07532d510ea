// Receive-side one's-complement accumulator, modulo 2^64-1 in carry-save form.
module mst_csum_acc64 (
    input  wire        clk,
    input  wire        rst,
    input  wire        in_valid,
    input  wire        in_first,
    input  wire        in_last,
    input  wire [63:0] in_data,
    input  wire [ 7:0] in_keep,
    output wire        out_valid,
    output wire [15:0] out_sum
);

  localparam integer DATA_W = 64;
  localparam integer LANES = 8;
  localparam integer WORD_W = 16;
  localparam integer WORDS = DATA_W / WORD_W;

  // INPUT WORDS
  // Lane 0 is the first byte on the wire, so each big-endian word is {lane 2k, lane 2k+1}.
  // Where a word sits inside the 64 bits does not matter, because 2^16 is 1 modulo 2^16-1.
  reg     [DATA_W-1:0] word_value;
  integer              lane;
  always @(*) begin
    word_value = {DATA_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      word_value[(lane^1)*8+:8] = in_data[lane*8+:8] & {8{in_keep[lane]}};
    end
  end

  // ACCUMULATOR
  reg [DATA_W-1:0] acc_sum_reg;
  reg [DATA_W-1:0] acc_carry_reg;
  reg [DATA_W-1:0] acc_sum_next;
  reg [DATA_W-1:0] acc_carry_next;
  wire [DATA_W-1:0] old_sum = in_first ? {DATA_W{1'b0}} : acc_sum_reg;
  wire [DATA_W-1:0] old_carry = in_first ? {DATA_W{1'b0}} : acc_carry_reg;
  wire [DATA_W-1:0] new_carry = (old_sum & old_carry) | (old_sum & word_value) |
      (old_carry & word_value);

  always @(*) begin
    acc_sum_next   = acc_sum_reg;
    acc_carry_next = acc_carry_reg;
    if (in_valid) begin
      acc_sum_next   = old_sum ^ old_carry ^ word_value;
      acc_carry_next = {new_carry[DATA_W-2:0], new_carry[DATA_W-1]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      acc_sum_reg   <= {DATA_W{1'b0}};
      acc_carry_reg <= {DATA_W{1'b0}};
    end else begin
      acc_sum_reg   <= acc_sum_next;
      acc_carry_reg <= acc_carry_next;
    end
  end

  // FOLD CONTROL
  reg fold_valid_reg;
  reg pair_valid_reg;
  reg out_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      fold_valid_reg <= 1'b0;
      pair_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      fold_valid_reg <= in_valid & in_last;
      pair_valid_reg <= fold_valid_reg;
      out_valid_reg  <= pair_valid_reg;
    end
  end

  // FOLD TO 16 BITS
  // The accumulator is read in the cycle after in_last, before a following in_first replaces it.
  wire [WORD_W-1:0] sum_fold;
  wire [WORD_W-1:0] carry_fold;
  wire [WORD_W-1:0] total;
  reg  [WORD_W-1:0] sum_fold_reg;
  reg  [WORD_W-1:0] carry_fold_reg;
  reg  [WORD_W-1:0] out_sum_reg;

  mst_csum_csa #(
      .N    (WORDS),
      .WIDTH(WORD_W)
  ) u_fold_sum (
      .operands(acc_sum_reg),
      .sum     (sum_fold)
  );

  mst_csum_csa #(
      .N    (WORDS),
      .WIDTH(WORD_W)
  ) u_fold_carry (
      .operands(acc_carry_reg),
      .sum     (carry_fold)
  );

  mst_csum_add16 #(
      .WIDTH(WORD_W)
  ) u_fold_pair (
      .a  (sum_fold_reg),
      .b  (carry_fold_reg),
      .sum(total)
  );

  always @(posedge clk) begin
    if (fold_valid_reg) begin
      sum_fold_reg   <= sum_fold;
      carry_fold_reg <= carry_fold;
    end
    if (pair_valid_reg) begin
      out_sum_reg <= total;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_sum   = out_sum_reg;

endmodule
