// Binary to fixed-width ASCII decimal in four pipeline stages.
module mst_dec_fmt (
    input  wire         clk,
    input  wire         rst,
    input  wire         in_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // bits 62:50 repeat the sign below 10^15
    input  wire [ 63:0] in_value,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  4:0] in_width,
    input  wire [  3:0] in_scale,
    input  wire [  1:0] in_tag,
    input  wire [  1:0] in_field,
    output wire         out_valid,
    output wire [159:0] out_text,
    output wire [  1:0] out_tag,
    output wire [  1:0] out_field,
    output wire [  7:0] out_bytesum
);

  // Digit weights of 2^i summed per decimal column and two carry rounds avoid any wide multiply.
  localparam integer MAG_BITS = 50;  // magnitude below 10^15
  localparam integer DIGITS = 15;
  localparam integer CHARS = 20;
  localparam integer OPS = MAG_BITS + 1;  // bit weights and the +1 of a negation
  localparam integer SUM_W = 8;  // column sums stay below 256
  localparam integer CARRY_W = 6;  // column after the first carry round
  localparam integer ROUNDS = 10;  // 3:2 levels enough for OPS operands

  localparam [1:0] KIND_BLANK = 2'd0;
  localparam [1:0] KIND_DIGIT = 2'd1;
  localparam [1:0] KIND_POINT = 2'd2;
  localparam [1:0] KIND_MINUS = 2'd3;

  localparam [7:0] CHAR_ZERO = 8'h30;
  localparam [7:0] CHAR_POINT = 8'h2e;
  localparam [7:0] CHAR_MINUS = 8'h2d;

  // DIGIT WEIGHT TABLE
  // Entry (bit i, column j) is decimal digit j of 2^i, found by doubling a BCD number.
  function automatic [MAG_BITS*DIGITS*4-1:0] weight_table(input integer bits);
    reg [DIGITS*4-1:0] power;
    reg [4:0] digit;
    reg carry;
    integer i;
    integer j;
    begin
      weight_table = {MAG_BITS * DIGITS * 4{1'b0}};
      power = {{(DIGITS - 1) * 4{1'b0}}, 4'd1};
      for (i = 0; i < bits; i = i + 1) begin
        weight_table[i*DIGITS*4+:DIGITS*4] = power;
        carry = 1'b0;
        for (j = 0; j < DIGITS; j = j + 1) begin
          digit = {power[j*4+:4], carry};
          carry = (digit >= 5'd10);
          if (carry) digit = digit - 5'd10;
          power[j*4+:4] = digit[3:0];
        end
      end
    end
  endfunction

  localparam [MAG_BITS*DIGITS*4-1:0] WEIGHTS = weight_table(MAG_BITS);

  // CARRY-SAVE SUM
  // Reduces OPS operands modulo 256 through 3:2 levels to two rows.
  function automatic [2*SUM_W-1:0] tree_rows(input [OPS*SUM_W-1:0] operands);
    reg [OPS*SUM_W-1:0] level_in;
    reg [OPS*SUM_W-1:0] level_out;
    reg [SUM_W-1:0] x;
    reg [SUM_W-1:0] y;
    reg [SUM_W-1:0] z;
    /* verilator lint_off UNUSEDSIGNAL */  // the top carry is dropped, sums are modulo 256
    reg [SUM_W-1:0] majority;
    /* verilator lint_on UNUSEDSIGNAL */
    integer count;
    integer count_out;
    integer round;
    integer group;
    begin
      level_in = operands;
      count = OPS;
      for (round = 0; round < ROUNDS; round = round + 1) begin
        level_out = {OPS * SUM_W{1'b0}};
        count_out = 0;
        for (group = 0; group < OPS; group = group + 3) begin
          if (group + 2 < count) begin
            x = level_in[group*SUM_W+:SUM_W];
            y = level_in[(group+1)*SUM_W+:SUM_W];
            z = level_in[(group+2)*SUM_W+:SUM_W];
            majority = (x & y) | (x & z) | (y & z);
            level_out[count_out*SUM_W+:SUM_W] = x ^ y ^ z;
            level_out[(count_out+1)*SUM_W+:SUM_W] = {majority[SUM_W-2:0], 1'b0};
            count_out = count_out + 2;
          end else if (group < count) begin
            level_out[count_out*SUM_W+:SUM_W] = level_in[group*SUM_W+:SUM_W];
            count_out = count_out + 1;
            if (group + 1 < count) begin
              level_out[count_out*SUM_W+:SUM_W] = level_in[(group+1)*SUM_W+:SUM_W];
              count_out = count_out + 1;
            end
          end
        end
        if (count > 2) begin
          level_in = level_out;
          count = count_out;
        end
      end
      tree_rows = level_in[2*SUM_W-1:0];
    end
  endfunction

  function automatic [SUM_W-1:0] tree_sum(input [OPS*SUM_W-1:0] operands);
    reg [2*SUM_W-1:0] rows;
    begin
      rows = tree_rows(operands);
      tree_sum = rows[SUM_W-1:0] + rows[SUM_W+:SUM_W];
    end
  endfunction

  // STAGE 1: COLUMN SUMS
  // A negative value is summed as its complement with one added to the ones column. Each column
  // is registered as two carry-save rows and added in stage 2, because the value arrives late.
  wire                         negative = in_value[63];
  wire    [      MAG_BITS-1:0] magnitude_bits = in_value[MAG_BITS-1:0] ^ {MAG_BITS{negative}};
  reg     [DIGITS*2*SUM_W-1:0] column_rows;
  reg     [     OPS*SUM_W-1:0] column_operands;
  integer                      column;
  integer                      bit_index;

  always @(*) begin
    column_rows = {DIGITS * 2 * SUM_W{1'b0}};
    for (column = 0; column < DIGITS; column = column + 1) begin
      column_operands = {OPS * SUM_W{1'b0}};
      for (bit_index = 0; bit_index < MAG_BITS; bit_index = bit_index + 1) begin
        column_operands[bit_index*SUM_W+:SUM_W] = {
          4'd0, WEIGHTS[(bit_index*DIGITS+column)*4+:4] & {4{magnitude_bits[bit_index]}}
        };
      end
      if (column == 0) column_operands[MAG_BITS*SUM_W+:SUM_W] = {7'd0, negative};
      column_rows[column*2*SUM_W+:2*SUM_W] = tree_rows(column_operands);
    end
  end

  reg                      st1_valid_reg;
  reg [DIGITS*2*SUM_W-1:0] st1_rows_reg;
  reg                      st1_negative_reg;
  reg [               4:0] st1_width_reg;
  reg [               3:0] st1_scale_reg;
  reg [               1:0] st1_tag_reg;
  reg [               1:0] st1_field_reg;

  always @(posedge clk) begin
    if (rst) st1_valid_reg <= 1'b0;
    else st1_valid_reg <= in_valid;
  end

  // The data registers load on every edge, so that the late valid reaches one flop only.
  always @(posedge clk) begin
    st1_rows_reg     <= column_rows;
    st1_negative_reg <= negative;
    st1_width_reg    <= in_width;
    st1_scale_reg    <= in_scale;
    st1_tag_reg      <= in_tag;
    st1_field_reg    <= in_field;
  end

  // STAGE 2: FIRST CARRY ROUND
  // Dividing by ten is a multiply by 205 and a shift of 11, exact for sums below 1029.
  reg     [  DIGITS*SUM_W-1:0] column_total;
  reg     [DIGITS*CARRY_W-1:0] carried;
  /* verilator lint_off UNUSEDSIGNAL */  // only the quotient bits of the product are read
  reg     [         SUM_W+7:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [               4:0] tens         [0:DIGITS-1];
  reg     [               3:0] ones         [0:DIGITS-1];
  integer                      digit_index;

  always @(*) begin
    for (digit_index = 0; digit_index < DIGITS; digit_index = digit_index + 1) begin
      column_total[digit_index*SUM_W+:SUM_W] = st1_rows_reg[digit_index*2*SUM_W+:SUM_W] +
          st1_rows_reg[digit_index*2*SUM_W+SUM_W+:SUM_W];
      scaled = {8'd0, column_total[digit_index*SUM_W+:SUM_W]} * 16'd205;
      tens[digit_index] = scaled[15:11];
      ones[digit_index] = column_total[digit_index*SUM_W+:4] - {tens[digit_index][2:0], 1'b0} -
          {tens[digit_index][0], 3'b000};
    end
    for (digit_index = 0; digit_index < DIGITS; digit_index = digit_index + 1) begin
      if (digit_index == 0) carried[0+:CARRY_W] = {2'd0, ones[0]};
      else
        carried[digit_index*CARRY_W+:CARRY_W] = {2'd0, ones[digit_index]} +
            {1'b0, tens[digit_index-1]};
    end
  end

  reg                      st2_valid_reg;
  reg [DIGITS*CARRY_W-1:0] st2_column_reg;
  reg                      st2_negative_reg;
  reg [               4:0] st2_width_reg;
  reg [               3:0] st2_scale_reg;
  reg [               1:0] st2_tag_reg;
  reg [               1:0] st2_field_reg;

  always @(posedge clk) begin
    if (rst) st2_valid_reg <= 1'b0;
    else st2_valid_reg <= st1_valid_reg;
  end

  always @(posedge clk) begin
    if (st1_valid_reg) begin
      st2_column_reg   <= carried;
      st2_negative_reg <= st1_negative_reg;
      st2_width_reg    <= st1_width_reg;
      st2_scale_reg    <= st1_scale_reg;
      st2_tag_reg      <= st1_tag_reg;
      st2_field_reg    <= st1_field_reg;
    end
  end

  // STAGE 3: SECOND CARRY ROUND AND DECIMAL LOOKAHEAD
  /* verilator lint_off UNUSEDSIGNAL */  // only the quotient bits of the product are read
  reg     [ CARRY_W+3:0] scaled_small;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [         1:0] tens_small      [0:DIGITS-1];
  reg     [         3:0] ones_small      [0:DIGITS-1];
  reg     [         3:0] partial         [0:DIGITS-1];
  reg     [  DIGITS-1:0] digit_generate;
  reg     [  DIGITS-1:0] digit_propagate;
  reg     [  DIGITS-1:0] group_generate;
  reg     [  DIGITS-1:0] group_propagate;
  reg     [  DIGITS-1:0] next_generate;
  reg     [  DIGITS-1:0] next_propagate;
  reg     [    DIGITS:0] digit_carry;
  reg     [DIGITS*4-1:0] digits;
  reg     [         4:0] digit_total;
  /* verilator lint_off UNUSEDSIGNAL */  // the wrapped digit is below 4 bits
  reg     [         4:0] digit_wrapped;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                prefix_level;

  always @(*) begin
    // Multiply by 13 and shift by 7, exact for the column range below 64.
    for (digit_index = 0; digit_index < DIGITS; digit_index = digit_index + 1) begin
      scaled_small = {4'd0, st2_column_reg[digit_index*CARRY_W+:CARRY_W]} * 10'd13;
      tens_small[digit_index] = scaled_small[8:7];
      ones_small[digit_index] = st2_column_reg[digit_index*CARRY_W+:4] -
          {tens_small[digit_index], 1'b0} - {tens_small[digit_index][0], 3'b000};
    end

    // Partial digits below 13, with carry generate and propagate.
    for (digit_index = 0; digit_index < DIGITS; digit_index = digit_index + 1) begin
      if (digit_index == 0) partial[0] = ones_small[0];
      else partial[digit_index] = ones_small[digit_index] + {2'd0, tens_small[digit_index-1]};
      digit_generate[digit_index]  = (partial[digit_index] >= 4'd10);
      digit_propagate[digit_index] = (partial[digit_index] == 4'd9);
    end

    // Kogge-Stone over the digits.
    group_generate  = digit_generate;
    group_propagate = digit_propagate;
    for (prefix_level = 1; prefix_level < DIGITS; prefix_level = prefix_level * 2) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (digit_index = prefix_level; digit_index < DIGITS; digit_index = digit_index + 1) begin
        next_generate[digit_index] = group_generate[digit_index] |
            (group_propagate[digit_index] & group_generate[digit_index-prefix_level]);
        next_propagate[digit_index] = group_propagate[digit_index] &
            group_propagate[digit_index-prefix_level];
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
    digit_carry = {group_generate, 1'b0};

    for (digit_index = 0; digit_index < DIGITS; digit_index = digit_index + 1) begin
      digit_total = {1'b0, partial[digit_index]} + {4'd0, digit_carry[digit_index]};
      digit_wrapped = digit_total - 5'd10;
      digits[digit_index*4+:4] = (digit_total >= 5'd10) ? digit_wrapped[3:0] : digit_total[3:0];
    end
  end

  // Character plan from width and scale, character 0 leftmost.
  reg     [CHARS*2-1:0] char_kind;
  reg     [CHARS*5-1:0] char_digit;
  reg     [        4:0] from_right;
  reg                   has_point;
  integer               char_index;

  always @(*) begin
    has_point = (st2_scale_reg != 4'd0);
    for (char_index = 0; char_index < CHARS; char_index = char_index + 1) begin
      from_right = st2_width_reg - 5'd1 - char_index[4:0];
      char_digit[char_index*5+:5] = (has_point && from_right > {1'b0, st2_scale_reg}) ?
          from_right - 5'd1 : from_right;
      if (char_index[4:0] >= st2_width_reg) char_kind[char_index*2+:2] = KIND_BLANK;
      else if (char_index == 0 && st2_negative_reg) char_kind[char_index*2+:2] = KIND_MINUS;
      else if (has_point && from_right == {1'b0, st2_scale_reg})
        char_kind[char_index*2+:2] = KIND_POINT;
      else char_kind[char_index*2+:2] = KIND_DIGIT;
    end
  end

  // Fixed part of the byte sum: every digit character counts 0x30, a minus 3 less.
  wire [3:0] digit_chars = st2_width_reg[3:0] - {3'd0, has_point};
  wire [7:0] fixed_bytesum = {digit_chars[2:0], 5'd0} + {digit_chars, 4'd0} +
      (has_point ? CHAR_POINT : 8'd0) - (st2_negative_reg ? 8'd3 : 8'd0);

  reg st3_valid_reg;
  reg [DIGITS*4-1:0] st3_digits_reg;
  reg [CHARS*2-1:0] st3_kind_reg;
  reg [CHARS*5-1:0] st3_digit_reg;
  reg [7:0] st3_fixed_reg;
  reg [1:0] st3_tag_reg;
  reg [1:0] st3_field_reg;

  always @(posedge clk) begin
    if (rst) st3_valid_reg <= 1'b0;
    else st3_valid_reg <= st2_valid_reg;
  end

  always @(posedge clk) begin
    if (st2_valid_reg) begin
      st3_digits_reg <= digits;
      st3_kind_reg   <= char_kind;
      st3_digit_reg  <= char_digit;
      st3_fixed_reg  <= fixed_bytesum;
      st3_tag_reg    <= st2_tag_reg;
      st3_field_reg  <= st2_field_reg;
    end
  end

  // STAGE 4: CHARACTERS AND BYTE SUM
  // Every nonzero digit is inside the field, so the byte sum needs no character positions.
  reg [        127:0] digits_padded;  // 32 digits, so every 5-bit index is in range
  reg [          3:0] chosen_digit;
  reg [  CHARS*8-1:0] text;
  reg [OPS*SUM_W-1:0] sum_operands;

  always @(*) begin
    digits_padded = {{(32 - DIGITS) * 4{1'b0}}, st3_digits_reg};
    for (char_index = 0; char_index < CHARS; char_index = char_index + 1) begin
      chosen_digit = digits_padded[st3_digit_reg[char_index*5+:5]*4+:4];
      case (st3_kind_reg[char_index*2+:2])
        KIND_DIGIT: text[char_index*8+:8] = CHAR_ZERO | {4'd0, chosen_digit};
        KIND_POINT: text[char_index*8+:8] = CHAR_POINT;
        KIND_MINUS: text[char_index*8+:8] = CHAR_MINUS;
        default:    text[char_index*8+:8] = 8'd0;
      endcase
    end

    sum_operands = {OPS * SUM_W{1'b0}};
    for (digit_index = 0; digit_index < DIGITS; digit_index = digit_index + 1) begin
      sum_operands[digit_index*SUM_W+:SUM_W] = {4'd0, st3_digits_reg[digit_index*4+:4]};
    end
    sum_operands[DIGITS*SUM_W+:SUM_W] = st3_fixed_reg;
  end

  wire [  7:0] bytesum = tree_sum(sum_operands);

  reg          out_valid_reg;
  reg  [159:0] out_text_reg;
  reg  [  7:0] out_bytesum_reg;
  reg  [  1:0] out_tag_reg;
  reg  [  1:0] out_field_reg;

  always @(posedge clk) begin
    if (rst) out_valid_reg <= 1'b0;
    else out_valid_reg <= st3_valid_reg;
  end

  always @(posedge clk) begin
    if (st3_valid_reg) begin
      out_text_reg    <= text;
      out_bytesum_reg <= bytesum;
      out_tag_reg     <= st3_tag_reg;
      out_field_reg   <= st3_field_reg;
    end
  end

  assign out_valid   = out_valid_reg;
  assign out_text    = out_text_reg;
  assign out_bytesum = out_bytesum_reg;
  assign out_tag     = out_tag_reg;
  assign out_field   = out_field_reg;

endmodule
