// Template commit datapath: BodyLength text, row merge and the sums over the payload rows.
module mst_tmpl_rows (
    input wire clk,

    // CONTROL
    input wire row_load,   // row read data is valid
    input wire sum_clear,  // commit starts
    input wire text_load,  // BodyLength row read
    input wire sum_add,    // sum row add

    // ROW
    input  wire [  2:0] row,
    input  wire [255:0] ram_rdata,
    input  wire         host_patch,
    input  wire [  4:2] req_off,
    input  wire [ 31:0] req_wdata,
    input  wire [  3:0] req_wstrb,
    output reg  [255:0] merged_row,

    // DESCRIPTOR
    input wire [ 8:0] len,
    input wire [ 1:0] body_digits,
    input wire [ 7:0] body_off,
    input wire        trl_en,
    input wire [ 7:0] trl_off,
    input wire [ 7:0] slot_off,
    input wire [ 3:0] fld_en,
    input wire [31:0] fld_off,
    input wire [19:0] fld_width,

    // SUMS
    output wire [15:0] psum,
    output wire [15:0] lsum,
    output wire [ 7:0] fixsum,
    output wire [15:0] slot_value
);

  `include "mst_defs.vh"

  localparam integer ROW_BYTES = 32;

  // COMMIT DATAPATH
  reg [255:0] row_data_reg;
  reg [15:0] psum_reg;
  reg [15:0] lsum_reg;
  reg [7:0] fixsum_reg;
  reg [15:0] slot_value_reg;
  reg [9:0] body_value_reg;
  reg [23:0] body_text_reg;

  // BODY LENGTH TEXT
  // The body runs from the byte after the BodyLength delimiter to the byte before "10=".
  wire [9:0] body_value = {2'b00, trl_off} - 10'd3 -
      ({2'b00, body_off} + {8'd0, body_digits} + 10'd1);
  reg [3:0] body_hundreds;
  reg [3:0] body_tens;
  reg [3:0] body_units;
  reg [9:0] body_rest;
  always @(*) begin
    body_rest = body_value_reg;
    body_hundreds = 4'd0;
    if (body_rest >= 10'd200) begin
      body_hundreds = 4'd2;
      body_rest = body_rest - 10'd200;
    end else if (body_rest >= 10'd100) begin
      body_hundreds = 4'd1;
      body_rest = body_rest - 10'd100;
    end
    body_tens = 4'd0;
    if (body_rest >= 10'd90) begin
      body_tens = 4'd9;
      body_rest = body_rest - 10'd90;
    end else if (body_rest >= 10'd80) begin
      body_tens = 4'd8;
      body_rest = body_rest - 10'd80;
    end else if (body_rest >= 10'd70) begin
      body_tens = 4'd7;
      body_rest = body_rest - 10'd70;
    end else if (body_rest >= 10'd60) begin
      body_tens = 4'd6;
      body_rest = body_rest - 10'd60;
    end else if (body_rest >= 10'd50) begin
      body_tens = 4'd5;
      body_rest = body_rest - 10'd50;
    end else if (body_rest >= 10'd40) begin
      body_tens = 4'd4;
      body_rest = body_rest - 10'd40;
    end else if (body_rest >= 10'd30) begin
      body_tens = 4'd3;
      body_rest = body_rest - 10'd30;
    end else if (body_rest >= 10'd20) begin
      body_tens = 4'd2;
      body_rest = body_rest - 10'd20;
    end else if (body_rest >= 10'd10) begin
      body_tens = 4'd1;
      body_rest = body_rest - 10'd10;
    end
    body_units = body_rest[3:0];
  end

  // Digits are right-aligned in the field, char 0 leftmost.
  reg [23:0] body_text;
  always @(*) begin
    case (body_digits)
      2'd1: body_text = {16'd0, 4'h3, body_units};
      2'd2: body_text = {8'd0, 4'h3, body_units, 4'h3, body_tens};
      default: body_text = {4'h3, body_units, 4'h3, body_tens, 4'h3, body_hundreds};
    endcase
  end

  // ROW MERGE
  reg [8:0] merge_pos;
  reg [8:0] merge_rel;
  integer merge_index;
  integer lane;
  always @(*) begin
    merged_row = row_data_reg;
    for (merge_index = 0; merge_index < ROW_BYTES; merge_index = merge_index + 1) begin
      merge_pos = {1'b0, row, 5'd0} + merge_index[8:0];
      merge_rel = merge_pos - {1'b0, body_off};
      if (host_patch) begin
        for (lane = 0; lane < 4; lane = lane + 1) begin
          if (merge_index[4:2] == req_off[4:2] && merge_index[1:0] == lane[1:0] &&
              req_wstrb[lane]) begin
            merged_row[merge_index*8+:8] = req_wdata[lane*8+:8];
          end
        end
      end else if (merge_pos >= {1'b0, body_off} && merge_rel < {7'd0, body_digits}) begin
        merged_row[merge_index*8+:8] = (merge_rel[1:0] == 2'd0) ? body_text_reg[7:0] :
            (merge_rel[1:0] == 2'd1) ? body_text_reg[15:8] : body_text_reg[23:16];
      end
    end
  end

  // ROW SUMS
  reg [255:0] in_len_row;
  reg [255:0] late_row;
  reg [255:0] fix_row;
  reg in_field;
  reg [8:0] field_rel;
  reg [8:0] sum_pos;
  integer sum_index;
  integer field;
  always @(*) begin
    in_len_row = 256'd0;
    late_row   = 256'd0;
    fix_row    = 256'd0;
    for (sum_index = 0; sum_index < ROW_BYTES; sum_index = sum_index + 1) begin
      sum_pos  = {1'b0, row, 5'd0} + sum_index[8:0];
      in_field = 1'b0;
      for (field = 0; field < MST_FIELDS; field = field + 1) begin
        field_rel = sum_pos - {1'b0, fld_off[field*8+:8]};
        if (fld_en[field] && sum_pos >= {1'b0, fld_off[field*8+:8]} &&
            field_rel < {4'd0, fld_width[field*5+:5]}) begin
          in_field = 1'b1;
        end
      end
      field_rel = sum_pos - {1'b0, trl_off};
      if (trl_en && sum_pos >= {1'b0, trl_off} && field_rel < 9'd3) begin
        in_field = 1'b1;
      end
      if (sum_pos < len) begin
        in_len_row[sum_index*8+:8] = row_data_reg[sum_index*8+:8];
        if (in_field) begin
          late_row[sum_index*8+:8] = row_data_reg[sum_index*8+:8];
        end
        if (trl_en && !in_field && sum_pos + 9'd3 < {1'b0, trl_off}) begin
          fix_row[sum_index*8+:8] = row_data_reg[sum_index*8+:8];
        end
      end
    end
  end

  // Payload byte 2k is the high byte of word k.
  function automatic [17*16-1:0] row_words(input [255:0] row_bytes, input [15:0] acc);
    integer word;
    begin
      row_words = {17 * 16{1'b0}};
      for (word = 0; word < 16; word = word + 1) begin
        row_words[word*16+:16] = {row_bytes[word*16+:8], row_bytes[word*16+8+:8]};
      end
      row_words[16*16+:16] = acc;
    end
  endfunction

  wire [15:0] psum_row;
  wire [15:0] lsum_row;

  mst_csum_csa #(
      .N    (17),
      .WIDTH(16)
  ) u_psum (
      .operands(row_words(in_len_row, psum_reg)),
      .sum     (psum_row)
  );

  mst_csum_csa #(
      .N    (17),
      .WIDTH(16)
  ) u_lsum (
      .operands(row_words(late_row, lsum_reg)),
      .sum     (lsum_row)
  );

  reg [7:0] fixsum_row;
  integer fix_index;
  always @(*) begin
    fixsum_row = fixsum_reg;
    for (fix_index = 0; fix_index < ROW_BYTES; fix_index = fix_index + 1) begin
      fixsum_row = fixsum_row + fix_row[fix_index*8+:8];
    end
  end

  reg [15:0] slot_value_row;
  reg [8:0] slot_pos;
  integer slot_index;
  always @(*) begin
    slot_value_row = slot_value_reg;
    for (slot_index = 0; slot_index < ROW_BYTES; slot_index = slot_index + 1) begin
      slot_pos = {1'b0, row, 5'd0} + slot_index[8:0];
      if (slot_pos == {1'b0, slot_off}) slot_value_row[15:8] = row_data_reg[slot_index*8+:8];
      if (slot_pos == {1'b0, slot_off} + 9'd1) begin
        slot_value_row[7:0] = row_data_reg[slot_index*8+:8];
      end
    end
  end

  // DATAPATH REGISTERS
  always @(posedge clk) begin
    if (row_load) begin
      row_data_reg <= ram_rdata;
    end

    if (sum_clear) begin
      body_value_reg <= body_value;
      psum_reg       <= 16'd0;
      lsum_reg       <= 16'd0;
      fixsum_reg     <= 8'd0;
      slot_value_reg <= 16'd0;
    end

    if (text_load) begin
      body_text_reg <= body_text;
    end

    if (sum_add) begin
      psum_reg       <= psum_row;
      lsum_reg       <= lsum_row;
      fixsum_reg     <= fixsum_row;
      slot_value_reg <= slot_value_row;
    end
  end

  assign psum       = psum_reg;
  assign lsum       = lsum_reg;
  assign fixsum     = fixsum_reg;
  assign slot_value = slot_value_reg;

endmodule
