// Late-field capture, deadlines, checksum terms and the patch mux in front of the MAC.
module mst_patcher #(
    parameter integer SPEC_EN = 1
) (
    input wire clk,
    input wire rst,

    // FIELD BEATS
    input wire        ord_fld_wr,
    input wire [ 1:0] ord_fld_tag,
    input wire [ 1:0] ord_fld_index,
    input wire [63:0] ord_fld_value,

    // SLOT OPEN WITH TEMPLATE METADATA
    input wire         ord_open_req,
    input wire         rtb_rsv_ok,
    input wire [  1:0] ord_open_tag,
    input wire [  5:0] ord_open_session,
    input wire [  8:0] tpl_meta_len,
    input wire [ 15:0] tpl_meta_psum,
    input wire [ 15:0] tpl_meta_lsum,
    input wire [  7:0] tpl_meta_fixsum,
    input wire [  3:0] tpl_meta_fld_en,
    input wire [  7:0] tpl_meta_fld_kind,
    input wire [ 31:0] tpl_meta_fld_off,
    input wire [ 19:0] tpl_meta_fld_width,
    input wire [ 15:0] tpl_meta_fld_scale,
    input wire [255:0] tpl_meta_fld_limit,
    input wire         tpl_meta_slot_en,
    input wire [  7:0] tpl_meta_slot_off,
    input wire [ 15:0] tpl_meta_slot_value,
    input wire         tpl_meta_trl_en,
    input wire [  7:0] tpl_meta_trl_off,

    // ORDER STATE
    input  wire       ord_start,
    input  wire [1:0] ord_start_tag,
    input  wire [3:0] ord_slot_commit,
    input  wire [3:0] ord_slot_kill,
    output wire [3:0] pt_rc_busy,
    output wire [3:0] pt_rc_fail,
    output wire       pt_done_valid,
    output wire [1:0] pt_done_tag,
    output wire       pt_done_good,
    output wire [3:0] pt_done_code,

    // BUILDER STREAM
    input wire        bld_valid,
    input wire [63:0] bld_data,
    input wire        bld_first,
    input wire        bld_last,
    input wire        bld_order,
    /* verilator lint_off UNUSEDSIGNAL */  // the checker compares it with the start tag
    input wire [ 1:0] bld_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 6:0] bld_payload_pos,
    input wire [ 6:0] bld_csum_pos,
    input wire [15:0] bld_tcp_sum,

    // PATCH POINT
    output reg  [63:0] pt_data,
    output wire        pt_abort,
    output wire [15:0] pt_payload_sum,
    output wire [ 8:0] pt_payload_len,
    output wire [ 5:0] pt_session
);

  `include "mst_defs.vh"
  `include "mst_csum_func.vh"

  localparam integer SLOTS = MST_SLOTS;
  localparam integer FIELDS = MST_FIELDS;
  localparam integer CELLS = SLOTS * FIELDS;  // one per slot and field, index slot*4+field
  localparam integer TEXT_W = 160;
  localparam integer ITEMS = FIELDS + 3;
  localparam integer ITEM_CSUM = FIELDS;
  localparam integer ITEM_SLOT = FIELDS + 1;
  localparam integer ITEM_TRAILER = FIELDS + 2;
  localparam integer POS_W = 11;
  localparam integer DEC_LATENCY = 4;

  // SLOT OPEN
  wire ord_open_valid = ord_open_req && rtb_rsv_ok;

  // SLOT DESCRIPTORS
  reg [8:0] len_reg[0:SLOTS-1];
  reg [15:0] psum_reg[0:SLOTS-1];
  reg [15:0] lsum_reg[0:SLOTS-1];
  reg [7:0] fixsum_reg[0:SLOTS-1];
  reg [3:0] fld_en_reg[0:SLOTS-1];
  reg [7:0] fld_kind_reg[0:SLOTS-1];
  reg [31:0] fld_off_reg[0:SLOTS-1];
  reg [19:0] fld_width_reg[0:SLOTS-1];
  reg [15:0] fld_scale_reg[0:SLOTS-1];
  reg [255:0] fld_limit_reg[0:SLOTS-1];
  reg slot_en_reg[0:SLOTS-1];
  reg [7:0] slot_off_reg[0:SLOTS-1];
  reg [15:0] slot_value_reg[0:SLOTS-1];
  reg trl_en_reg[0:SLOTS-1];
  reg [7:0] trl_off_reg[0:SLOTS-1];
  reg [5:0] session_reg[0:SLOTS-1];
  reg [SLOTS-1:0] gen_reg;

  integer s;
  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (ord_open_valid && ord_open_tag == s[1:0]) begin
        len_reg[s]        <= tpl_meta_len;
        psum_reg[s]       <= tpl_meta_psum;
        lsum_reg[s]       <= tpl_meta_lsum;
        fixsum_reg[s]     <= tpl_meta_fixsum;
        fld_en_reg[s]     <= tpl_meta_fld_en;
        fld_off_reg[s]    <= tpl_meta_fld_off;
        fld_width_reg[s]  <= tpl_meta_fld_width;
        fld_scale_reg[s]  <= tpl_meta_fld_scale;
        fld_limit_reg[s]  <= tpl_meta_fld_limit;
        slot_en_reg[s]    <= tpl_meta_slot_en;
        slot_off_reg[s]   <= tpl_meta_slot_off;
        slot_value_reg[s] <= tpl_meta_slot_value;
        trl_en_reg[s]     <= tpl_meta_trl_en;
        trl_off_reg[s]    <= tpl_meta_trl_off;
        session_reg[s]    <= ord_open_session;
      end
    end
  end

  // Field kinds steer the image write enables, so they are reset to keep power-up runs known.
  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (rst) fld_kind_reg[s] <= 8'd0;
      else if (ord_open_valid && ord_open_tag == s[1:0]) fld_kind_reg[s] <= tpl_meta_fld_kind;
    end
  end

  // FIELD DESCRIPTOR OF THE BEAT
  // A FIELD can arrive on the edge that opens its slot, so the metadata is taken straight from the RAM.
  wire beat_opening = ord_open_valid && ord_open_tag == ord_fld_tag;
  wire [7:0] beat_kinds = beat_opening ? tpl_meta_fld_kind : fld_kind_reg[ord_fld_tag];
  wire [19:0] beat_widths = beat_opening ? tpl_meta_fld_width : fld_width_reg[ord_fld_tag];
  wire [15:0] beat_scales = beat_opening ? tpl_meta_fld_scale : fld_scale_reg[ord_fld_tag];
  wire [255:0] beat_limits = beat_opening ? tpl_meta_fld_limit : fld_limit_reg[ord_fld_tag];
  wire [31:0] beat_offs = beat_opening ? tpl_meta_fld_off : fld_off_reg[ord_fld_tag];
  wire [1:0] beat_kind = beat_kinds[ord_fld_index*2+:2];
  wire [4:0] beat_width = beat_widths[ord_fld_index*5+:5];
  wire [3:0] beat_scale = beat_scales[ord_fld_index*4+:4];
  wire [63:0] beat_limit = beat_limits[ord_fld_index*64+:64];
  wire beat_odd = beat_offs[ord_fld_index*8];
  wire beat_ascii = beat_kind == MST_FK_ASCII;
  wire beat_gen = beat_opening ? !gen_reg[ord_fld_tag] : gen_reg[ord_fld_tag];
  wire [3:0] beat_cell = {ord_fld_tag, ord_fld_index};

  // BINARY PLACEMENT
  reg [63:0] bin_bytes;
  reg [2:0] bin_src;
  integer b;
  always @(*) begin
    bin_bytes = 64'd0;
    bin_src   = 3'd0;
    for (b = 0; b < 8; b = b + 1) begin
      if (b < beat_width) begin
        if (beat_kind == MST_FK_BIN_LE) begin
          bin_bytes[b*8+:8] = ord_fld_value[b*8+:8];
        end else begin
          bin_src = beat_width[2:0] - 3'd1 - b[2:0];
          bin_bytes[b*8+:8] = ord_fld_value[bin_src*8+:8];
        end
      end
    end
  end

  // DECIMAL CONVERSION
  wire dec_in_valid = ord_fld_wr && beat_ascii;
  wire dec_out_valid;
  wire [TEXT_W-1:0] dec_out_text;
  wire [1:0] dec_out_tag;
  wire [1:0] dec_out_field;
  wire [7:0] dec_out_bytesum;

  mst_dec_fmt u_dec (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (dec_in_valid),
      .in_value   (ord_fld_value),
      .in_width   (beat_width),
      .in_scale   (beat_scale),
      .in_tag     (ord_fld_tag),
      .in_field   (ord_fld_index),
      .out_valid  (dec_out_valid),
      .out_text   (dec_out_text),
      .out_tag    (dec_out_tag),
      .out_field  (dec_out_field),
      .out_bytesum(dec_out_bytesum)
  );

  // The slot generation and alignment travel beside the formatter, so that a result for a slot
  // that was closed and opened again meanwhile is dropped.
  reg [DEC_LATENCY-1:0] dec_gen_reg;
  reg [DEC_LATENCY-1:0] dec_odd_reg;
  always @(posedge clk) begin
    dec_gen_reg <= {dec_gen_reg[DEC_LATENCY-2:0], beat_gen};
    dec_odd_reg <= {dec_odd_reg[DEC_LATENCY-2:0], beat_odd};
  end

  wire [3:0] dec_cell = {dec_out_tag, dec_out_field};
  wire dec_write = dec_out_valid && dec_gen_reg[DEC_LATENCY-1] == gen_reg[dec_out_tag] &&
      !(ord_open_valid && ord_open_tag == dec_out_tag);

  // IMAGES
  // The write strobe comes from order control late in the cycle, so a FIELD beat reaches the
  // images and flags one edge later, from the sum stage. Until then every reader takes the
  // staged beat over the cell that it hits, which gives the same image on every edge.
  reg [TEXT_W-1:0] image_reg[0:CELLS-1];
  reg [CELLS-1:0] image_valid_reg;
  reg [CELLS-1:0] accepted_reg;  // FIELD taken, ASCII conversion possibly still running
  reg [TEXT_W-1:0] image_view[0:CELLS-1];
  reg [CELLS-1:0] image_valid_view;
  reg [CELLS-1:0] accepted_view;
  reg [15:0] fsum_reg[0:CELLS-1];
  reg [7:0] bsum_reg[0:CELLS-1];
  reg [CELLS-1:0] fsum_valid_reg;

  // Sum stage inputs, one binary and one ASCII image per edge
  reg rc_valid_reg;  // FIELD of any kind on the last edge, in bin_stage_cell_reg
  reg bin_stage_valid_reg;
  reg [3:0] bin_stage_cell_reg;
  reg bin_stage_gen_reg;
  reg bin_stage_odd_reg;
  reg [63:0] bin_stage_bytes_reg;
  reg asc_stage_valid_reg;
  reg [3:0] asc_stage_cell_reg;
  reg asc_stage_gen_reg;
  reg asc_stage_odd_reg;
  reg [TEXT_W-1:0] asc_stage_text_reg;
  reg [7:0] asc_stage_bsum_reg;

  wire bin_write = ord_fld_wr && !beat_ascii;

  function automatic [8*16-1:0] bytes_to_words(input [TEXT_W-1:0] text, input integer count);
    integer word;
    begin
      bytes_to_words = {8 * 16{1'b0}};
      for (word = 0; word < count; word = word + 1) begin
        bytes_to_words[word*16+:16] = {text[word*16+:8], text[word*16+8+:8]};
      end
    end
  endfunction

  wire [15:0] bin_words_sum;
  wire [15:0] asc_words_sum;
  wire [10*16-1:0] asc_words;
  genvar w;
  generate
    for (w = 0; w < 10; w = w + 1) begin : g_asc_word
      assign asc_words[w*16+:16] = {asc_stage_text_reg[w*16+:8], asc_stage_text_reg[w*16+8+:8]};
    end
  endgenerate

  mst_csum_csa #(
      .N    (4),
      .WIDTH(16)
  ) u_bin_sum (
      .operands({
        bin_stage_bytes_reg[48+:8],
        bin_stage_bytes_reg[56+:8],
        bin_stage_bytes_reg[32+:8],
        bin_stage_bytes_reg[40+:8],
        bin_stage_bytes_reg[16+:8],
        bin_stage_bytes_reg[24+:8],
        bin_stage_bytes_reg[0+:8],
        bin_stage_bytes_reg[8+:8]
      }),
      .sum(bin_words_sum)
  );

  mst_csum_csa #(
      .N    (10),
      .WIDTH(16)
  ) u_asc_sum (
      .operands(asc_words),
      .sum     (asc_words_sum)
  );

  reg [7:0] bin_bsum;
  integer sum_byte;
  always @(*) begin
    bin_bsum = 8'd0;
    for (sum_byte = 0; sum_byte < 8; sum_byte = sum_byte + 1) begin
      bin_bsum = bin_bsum + bin_stage_bytes_reg[sum_byte*8+:8];
    end
  end

  wire bin_sum_write = bin_stage_valid_reg &&
      bin_stage_gen_reg == gen_reg[bin_stage_cell_reg[3:2]] &&
      !(ord_open_valid && ord_open_tag == bin_stage_cell_reg[3:2]);
  wire asc_sum_write = asc_stage_valid_reg &&
      asc_stage_gen_reg == gen_reg[asc_stage_cell_reg[3:2]] &&
      !(ord_open_valid && ord_open_tag == asc_stage_cell_reg[3:2]);

  integer c;
  always @(posedge clk) begin
    bin_stage_cell_reg  <= beat_cell;
    bin_stage_gen_reg   <= beat_gen;
    bin_stage_odd_reg   <= beat_odd;
    bin_stage_bytes_reg <= bin_bytes;
    asc_stage_cell_reg  <= dec_cell;
    asc_stage_gen_reg   <= dec_gen_reg[DEC_LATENCY-1];
    asc_stage_odd_reg   <= dec_odd_reg[DEC_LATENCY-1];
    asc_stage_text_reg  <= dec_out_text;
    asc_stage_bsum_reg  <= dec_out_bytesum;

    for (c = 0; c < CELLS; c = c + 1) begin
      if (dec_write && dec_cell == c[3:0]) image_reg[c] <= dec_out_text;
      else if (bin_stage_valid_reg && bin_stage_cell_reg == c[3:0]) begin
        image_reg[c] <= {96'd0, bin_stage_bytes_reg};
      end

      if (bin_sum_write && bin_stage_cell_reg == c[3:0]) begin
        fsum_reg[c] <= bin_stage_odd_reg ? mst_csum_rot8(bin_words_sum) : bin_words_sum;
        bsum_reg[c] <= bin_bsum;
      end else if (asc_sum_write && asc_stage_cell_reg == c[3:0]) begin
        fsum_reg[c] <= asc_stage_odd_reg ? mst_csum_rot8(asc_words_sum) : asc_words_sum;
        bsum_reg[c] <= asc_stage_bsum_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      gen_reg             <= {SLOTS{1'b0}};
      image_valid_reg     <= {CELLS{1'b0}};
      accepted_reg        <= {CELLS{1'b0}};
      fsum_valid_reg      <= {CELLS{1'b0}};
      bin_stage_valid_reg <= 1'b0;
      asc_stage_valid_reg <= 1'b0;
    end else begin
      bin_stage_valid_reg <= bin_write;
      asc_stage_valid_reg <= dec_write;
      for (c = 0; c < CELLS; c = c + 1) begin
        // An open outranks the staged beat, because the beat belongs to the edge before.
        if (dec_write && dec_cell == c[3:0]) begin
          image_valid_reg[c] <= 1'b1;
        end else if (ord_open_valid && ord_open_tag == c[3:2]) begin
          image_valid_reg[c] <= 1'b0;
        end else if (bin_stage_valid_reg && bin_stage_cell_reg == c[3:0]) begin
          image_valid_reg[c] <= 1'b1;
        end
        if (ord_open_valid && ord_open_tag == c[3:2]) begin
          accepted_reg[c] <= 1'b0;
        end else if (rc_valid_reg && bin_stage_cell_reg == c[3:0]) begin
          accepted_reg[c] <= 1'b1;
        end
        if ((bin_sum_write && bin_stage_cell_reg == c[3:0]) ||
            (asc_sum_write && asc_stage_cell_reg == c[3:0])) begin
          fsum_valid_reg[c] <= 1'b1;
        end else if (ord_open_valid && ord_open_tag == c[3:2]) begin
          fsum_valid_reg[c] <= 1'b0;
        end
      end
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (ord_open_valid && ord_open_tag == s[1:0]) gen_reg[s] <= !gen_reg[s];
      end
    end
  end

  integer cell_index;
  always @(*) begin
    for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
      image_view[cell_index] = image_reg[cell_index];
      image_valid_view[cell_index] = image_valid_reg[cell_index];
      accepted_view[cell_index] = accepted_reg[cell_index];
      if (bin_stage_valid_reg && bin_stage_cell_reg == cell_index[3:0]) begin
        image_view[cell_index] = {96'd0, bin_stage_bytes_reg};
        image_valid_view[cell_index] = 1'b1;
      end
      if (rc_valid_reg && bin_stage_cell_reg == cell_index[3:0]) accepted_view[cell_index] = 1'b1;
    end
  end

  // RANGE CHECK
  // The compare runs on the beat itself and its result is registered with the value, so a range
  // failure takes effect on the edge after the FIELD beat, where it meets a commit on that beat.
  reg [1:0] rc_tag_reg;
  reg [SLOTS-1:0] rc_fail_reg;

  wire signed [64:0] beat_value_wide = {ord_fld_value[63], ord_fld_value};
  wire signed [64:0] beat_limit_wide = {1'b0, beat_limit};
  wire beat_out = (beat_value_wide > beat_limit_wide) || (beat_value_wide < -beat_limit_wide);
  wire [SLOTS-1:0] beat_fail = beat_out ? (4'b0001 << ord_fld_tag) : 4'b0000;

  always @(posedge clk) begin
    rc_tag_reg <= ord_fld_tag;
  end

  always @(posedge clk) begin
    if (rst) begin
      rc_valid_reg <= 1'b0;
      rc_fail_reg  <= {SLOTS{1'b0}};
    end else begin
      rc_valid_reg <= ord_fld_wr;
      rc_fail_reg  <= ord_fld_wr ? beat_fail : 4'b0000;
    end
  end

  assign pt_rc_busy = rc_valid_reg ? (4'b0001 << rc_tag_reg) : 4'b0000;
  assign pt_rc_fail = rc_fail_reg;

  // FRAME SLOT
  reg [ 1:0] frame_tag_reg;
  reg [15:0] tcp_sum_reg;
  always @(posedge clk) begin
    if (rst) frame_tag_reg <= 2'd0;
    else if (ord_start) frame_tag_reg <= ord_start_tag;
    // The builder's sum settles by the third word and holds to the last one, well ahead
    // of the checksum word, so it is taken on every word of the frame.
    if (bld_valid) tcp_sum_reg <= bld_tcp_sum;
  end

  // The first word is at the patch point in the cycle of ord_start, before the tag is registered.
  wire [1:0] ftag = ord_start ? ord_start_tag : frame_tag_reg;
  wire [3:0] frame_fld_en = fld_en_reg[ftag];
  wire frame_slot_en = slot_en_reg[ftag];
  wire frame_trl_en = trl_en_reg[ftag];

  reg [15:0] frame_fsum[0:FIELDS-1];
  reg [7:0] frame_bsum[0:FIELDS-1];
  reg [FIELDS-1:0] frame_image_valid;
  reg frame_fsum_all;
  integer f;
  always @(*) begin
    frame_fsum_all = 1'b1;
    for (f = 0; f < FIELDS; f = f + 1) begin
      frame_fsum[f] = frame_fld_en[f] ? fsum_reg[{ftag, f[1:0]}] : 16'd0;
      frame_bsum[f] = frame_fld_en[f] ? bsum_reg[{ftag, f[1:0]}] : 8'd0;
      frame_image_valid[f] = image_valid_view[{ftag, f[1:0]}];
      if (frame_fld_en[f] && !fsum_valid_reg[{ftag, f[1:0]}]) frame_fsum_all = 1'b0;
    end
  end

  // FIX TRAILER TERM
  wire [7:0] trl_value = fixsum_reg[ftag] + frame_bsum[0] + frame_bsum[1] + frame_bsum[2] +
      frame_bsum[3];
  reg [3:0] trl_hundreds;
  reg [3:0] trl_tens;
  reg [7:0] trl_rest;
  integer digit;
  always @(*) begin
    trl_rest = trl_value;
    if (trl_rest >= 8'd200) begin
      trl_hundreds = 4'd2;
      trl_rest = trl_rest - 8'd200;
    end else if (trl_rest >= 8'd100) begin
      trl_hundreds = 4'd1;
      trl_rest = trl_rest - 8'd100;
    end else begin
      trl_hundreds = 4'd0;
    end
    trl_tens = 4'd0;
    for (digit = 9; digit >= 1; digit = digit - 1) begin
      if (trl_tens == 4'd0 && trl_rest >= digit[7:0] * 8'd10) trl_tens = digit[3:0];
    end
    trl_rest = trl_rest - {4'd0, trl_tens} * 8'd10;
  end

  wire [23:0] trl_digits = {4'h3, trl_rest[3:0], 4'h3, trl_tens, 4'h3, trl_hundreds};
  wire [15:0] trl_pair = mst_csum_eac16(
      {trl_digits[7:0], trl_digits[15:8]}, {trl_digits[23:16], 8'd0}
  );
  wire [15:0] trl_term = trl_off_reg[ftag][0] ? mst_csum_rot8(trl_pair) : trl_pair;

  reg [23:0] trl_digits_reg;
  reg [15:0] trl_term_reg;
  reg trl_complete_reg;
  always @(posedge clk) begin
    trl_digits_reg <= trl_digits;
    trl_term_reg   <= frame_trl_en ? trl_term : 16'd0;
  end

  // CHECKSUM, PAYLOAD SUM AND BALANCE SLOT
  wire [15:0] lsum = lsum_reg[ftag];
  wire [15:0] csum_total;
  wire [15:0] payload_total;
  wire [15:0] slot_total;
  wire [15:0] slot_base = slot_off_reg[ftag][0] ? mst_csum_rot8(
      slot_value_reg[ftag]
  ) : slot_value_reg[ftag];

  mst_csum_csa #(
      .N    (7),
      .WIDTH(16)
  ) u_csum (
      .operands({
        tcp_sum_reg, ~lsum, frame_fsum[0], frame_fsum[1], frame_fsum[2], frame_fsum[3], trl_term_reg
      }),
      .sum(csum_total)
  );

  mst_csum_csa #(
      .N    (7),
      .WIDTH(16)
  ) u_payload (
      .operands({
        psum_reg[ftag],
        ~lsum,
        frame_fsum[0],
        frame_fsum[1],
        frame_fsum[2],
        frame_fsum[3],
        trl_term_reg
      }),
      .sum(payload_total)
  );

  // Absent fields add zero, not the negative zero that their complement would be.
  mst_csum_csa #(
      .N    (6),
      .WIDTH(16)
  ) u_slot (
      .operands({
        slot_base,
        lsum,
        frame_fld_en[0] ? ~frame_fsum[0] : 16'd0,
        frame_fld_en[1] ? ~frame_fsum[1] : 16'd0,
        frame_fld_en[2] ? ~frame_fsum[2] : 16'd0,
        frame_fld_en[3] ? ~frame_fsum[3] : 16'd0
      }),
      .sum(slot_total)
  );

  reg [15:0] csum_reg;
  reg [15:0] payload_sum_reg;
  reg [15:0] slot_reg;
  reg csum_complete_reg;
  reg slot_complete_reg;
  always @(posedge clk) begin
    csum_reg        <= frame_slot_en ? ~tcp_sum_reg : ~csum_total;
    payload_sum_reg <= frame_slot_en ? psum_reg[ftag] : payload_total;
    slot_reg        <= slot_off_reg[ftag][0] ? mst_csum_rot8(slot_total) : slot_total;
  end

  always @(posedge clk) begin
    if (rst) begin
      trl_complete_reg  <= 1'b0;
      csum_complete_reg <= 1'b0;
      slot_complete_reg <= 1'b0;
    end else begin
      trl_complete_reg <= frame_fsum_all;
      csum_complete_reg <= frame_slot_en || (frame_fsum_all && (!frame_trl_en || trl_complete_reg));
      slot_complete_reg <= frame_fsum_all;
    end
  end

  // LANE MAP OF THE NEXT WORD
  reg [7:0] word_index_reg;
  wire frame_continues = bld_valid && bld_order && !bld_last;
  wire [7:0] next_index = bld_first ? 8'd1 : word_index_reg + 8'd1;
  wire [POS_W-1:0] next_base = {next_index, 3'd0};

  reg [POS_W-1:0] item_pos[0:ITEMS-1];
  reg [4:0] item_width[0:ITEMS-1];
  reg [ITEMS-1:0] item_en;
  always @(*) begin
    for (f = 0; f < FIELDS; f = f + 1) begin
      item_pos[f] = {4'd0, bld_payload_pos} + {3'd0, fld_off_reg[ftag][f*8+:8]};
      item_width[f] = fld_width_reg[ftag][f*5+:5];
      item_en[f] = frame_fld_en[f];
    end
    item_pos[ITEM_CSUM] = {4'd0, bld_csum_pos};
    item_width[ITEM_CSUM] = 5'd2;
    item_en[ITEM_CSUM] = 1'b1;
    item_pos[ITEM_SLOT] = {4'd0, bld_payload_pos} + {3'd0, slot_off_reg[ftag]};
    item_width[ITEM_SLOT] = 5'd2;
    item_en[ITEM_SLOT] = frame_slot_en;
    item_pos[ITEM_TRAILER] = {4'd0, bld_payload_pos} + {3'd0, trl_off_reg[ftag]};
    item_width[ITEM_TRAILER] = 5'd3;
    item_en[ITEM_TRAILER] = frame_trl_en;
  end

  reg [8*ITEMS-1:0] hit_next;
  reg [8*ITEMS*5-1:0] sel_next;
  reg [POS_W-1:0] rel;
  integer item;
  integer lane;
  always @(*) begin
    hit_next = {8 * ITEMS{1'b0}};
    sel_next = {8 * ITEMS * 5{1'b0}};
    for (item = 0; item < ITEMS; item = item + 1) begin
      for (lane = 0; lane < 8; lane = lane + 1) begin
        rel = next_base + lane[POS_W-1:0] - item_pos[item];
        if (frame_continues && item_en[item] && next_base + lane[POS_W-1:0] >= item_pos[item] &&
            rel < {6'd0, item_width[item]}) begin
          hit_next[item*8+lane] = 1'b1;
        end
        sel_next[(item*8+lane)*5+:5] = rel[4:0];
      end
    end
  end

  reg [  8*ITEMS-1:0] hit_reg;
  reg [8*ITEMS*5-1:0] sel_reg;
  always @(posedge clk) begin
    sel_reg <= sel_next;
    if (rst) begin
      hit_reg        <= {8 * ITEMS{1'b0}};
      word_index_reg <= 8'd0;
    end else begin
      hit_reg <= hit_next;
      if (bld_valid) word_index_reg <= next_index;
    end
  end

  // PATCH MUX
  // Where items overlap on a lane the last one wins. The winner is picked from the registered
  // hits alone and its byte is ORed in, so the images, which follow the start tag, pass no
  // chain of selects, and the builder's word passes a single AND-OR per lane.
  reg [255:0] frame_image[0:FIELDS-1];  // padded to the reach of a 5-bit byte select
  reg [4:0] sel;
  reg [7:0] item_byte[0:ITEMS-1];
  reg item_pick;
  reg [63:0] patch_data;
  reg [7:0] patch_lanes;
  reg miss;
  always @(*) begin
    for (f = 0; f < FIELDS; f = f + 1) frame_image[f] = {96'd0, image_view[{ftag, f[1:0]}]};
    patch_data = 64'd0;
    patch_lanes = 8'd0;
    miss = 1'b0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      for (f = 0; f < FIELDS; f = f + 1) begin
        sel = sel_reg[(f*8+lane)*5+:5];
        item_byte[f] = frame_image[f][sel*8+:8];
        if (hit_reg[f*8+lane] && !frame_image_valid[f]) miss = 1'b1;
      end
      sel = sel_reg[(ITEM_CSUM*8+lane)*5+:5];
      item_byte[ITEM_CSUM] = sel[0] ? csum_reg[7:0] : csum_reg[15:8];
      if (hit_reg[ITEM_CSUM*8+lane] && !csum_complete_reg) miss = 1'b1;
      sel = sel_reg[(ITEM_SLOT*8+lane)*5+:5];
      item_byte[ITEM_SLOT] = sel[0] ? slot_reg[7:0] : slot_reg[15:8];
      if (hit_reg[ITEM_SLOT*8+lane] && !slot_complete_reg) miss = 1'b1;
      sel = sel_reg[(ITEM_TRAILER*8+lane)*5+:5];
      item_byte[ITEM_TRAILER] = (sel[1:0] == 2'd0) ? trl_digits_reg[7:0] :
          (sel[1:0] == 2'd1) ? trl_digits_reg[15:8] : trl_digits_reg[23:16];
      if (hit_reg[ITEM_TRAILER*8+lane] && !trl_complete_reg) miss = 1'b1;

      for (item = ITEMS - 1; item >= 0; item = item - 1) begin
        item_pick = hit_reg[item*8+lane] && !patch_lanes[lane];
        patch_data[lane*8+:8] = patch_data[lane*8+:8] | (item_byte[item] & {8{item_pick}});
        patch_lanes[lane] = patch_lanes[lane] || hit_reg[item*8+lane];
      end
    end
  end

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      pt_data[lane*8+:8] = (bld_data[lane*8+:8] & {8{!patch_lanes[lane]}}) | patch_data[lane*8+:8];
    end
  end

  // FIELD DEADLINES
  // Each field gets the last edge of the specification, counted from the start word, and is
  // refused after it even where the datapath would still make the word. The count is the edge
  // that ends the current cycle, 0 for the first data word. A checksum deadline before that word
  // is clamped to it, because order control has already ended any order that reached its start
  // with such a field missing. Without SPEC_EN every order starts after its commit, which waits
  // for every field, a range check and no later commit, so none of these checks is built.
  wire word_late;  // a field missed its deadline or failed its range check on the wire
  wire last_late;  // the frame ended without a commit or with a range failure

  generate
    if (SPEC_EN != 0) begin : g_deadline
      reg [7:0] frame_edge_reg;
      reg [7:0] deadline_reg[0:FIELDS-1];
      reg [7:0] deadline_first[0:FIELDS-1];
      /* verilator lint_off UNUSEDSIGNAL */  // only the word of the position counts
      reg [8:0] field_pos;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [7:0] own_limit;
      reg [7:0] csum_word;
      reg [7:0] csum_margin;
      reg [7:0] csum_limit;
      integer field;
      wire [7:0] frame_edge = bld_first ? 8'd0 : frame_edge_reg;

      always @(*) begin
        csum_word = {4'd0, bld_csum_pos[6:3]};
        for (field = 0; field < FIELDS; field = field + 1) begin
          field_pos = {2'b00, bld_payload_pos} + {1'b0, fld_off_reg[ftag][field*8+:8]};
          if (fld_kind_reg[ftag][field*2+:2] == MST_FK_ASCII) begin
            own_limit   = {2'b00, field_pos[8:3]} - 8'd4;
            csum_margin = frame_trl_en ? 8'd7 : 8'd6;
          end else begin
            own_limit   = {2'b00, field_pos[8:3]};
            csum_margin = frame_trl_en ? 8'd3 : 8'd2;
          end
          csum_limit = (csum_word > csum_margin) ? csum_word - csum_margin : 8'd0;
          deadline_first[field] = (!frame_slot_en && csum_limit < own_limit) ? csum_limit :
              own_limit;
        end
      end

      // FIRST WORD DEADLINES
      // The count is 0 on the first word, so a field is due there when its own limit or the
      // checksum limit is 0. The positions arrive late, so both tests are compares of them
      // against values formed from the slot registers. The own limit is 0 when the field starts
      // in word 0 (word 4 for ASCII), and the lane carry of the offset selects which of two word
      // compares applies.
      reg [5:0] word_target;
      reg [5:0] word_target_carry;
      reg lane_carry;
      reg own_due;
      reg csum_due;
      reg [FIELDS-1:0] due_first;
      reg [FIELDS-1:0] due_later;
      always @(*) begin
        for (field = 0; field < FIELDS; field = field + 1) begin
          word_target = ((fld_kind_reg[ftag][field*2+:2] == MST_FK_ASCII) ? 6'd4 : 6'd0) -
              {1'b0, fld_off_reg[ftag][field*8+3+:5]};
          word_target_carry = word_target - 6'd1;
          lane_carry = bld_payload_pos[2:0] > ~fld_off_reg[ftag][field*8+:3];
          own_due = lane_carry ? {2'b00, bld_payload_pos[6:3]} == word_target_carry :
              {2'b00, bld_payload_pos[6:3]} == word_target;
          csum_due = bld_csum_pos[6:3] <= ((fld_kind_reg[ftag][field*2+:2] == MST_FK_ASCII) ?
              (frame_trl_en ? 4'd7 : 4'd6) : (frame_trl_en ? 4'd3 : 4'd2));
          due_first[field] = frame_fld_en[field] && !accepted_view[{ftag, field[1:0]}] &&
              (own_due || (!frame_slot_en && csum_due));
          due_later[field] = frame_fld_en[field] && !accepted_view[{ftag, field[1:0]}] &&
              frame_edge_reg >= deadline_reg[field];
        end
      end

      wire deadline_miss = bld_first ? |due_first : |due_later;

      always @(posedge clk) begin
        if (bld_valid && bld_order && bld_first) begin
          for (field = 0; field < FIELDS; field = field + 1) begin
            deadline_reg[field] <= deadline_first[field];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) frame_edge_reg <= 8'd0;
        else if (bld_valid && frame_edge != 8'hff) frame_edge_reg <= frame_edge + 8'd1;
      end

      assign word_late = deadline_miss || rc_fail_reg[ftag];
      assign last_late = rc_fail_reg[ftag] || !ord_slot_commit[ftag];
    end else begin : g_no_deadline
      assign word_late = 1'b0;
      assign last_late = 1'b0;

      /* verilator lint_off UNUSEDSIGNAL */
      wire deadline_inputs_unused = ^{accepted_view, ord_slot_commit};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // FRAME OUTCOME
  // The decision is taken in the cycle after the last word, which is the edge that places it in
  // the first MAC register. A commit or abort accepted on that edge still counts.
  reg frame_open_reg;
  reg post_last_reg;
  wire order_word = bld_valid && bld_order && (bld_first || frame_open_reg);
  wire kill = ord_slot_kill[ftag];
  wire abort_now = (order_word && (kill || miss || word_late)) ||
      (post_last_reg && (kill || last_late));

  always @(posedge clk) begin
    if (rst) begin
      frame_open_reg <= 1'b0;
      post_last_reg  <= 1'b0;
    end else begin
      if (order_word) frame_open_reg <= !bld_last && !abort_now;
      post_last_reg <= order_word && bld_last && !abort_now;
    end
  end

  assign pt_done_valid = abort_now || post_last_reg;
  assign pt_done_tag = ftag;
  assign pt_done_good = !abort_now;

  // A killed order takes its code from order control, which holds it, so the kill flags stay off
  // this output.
  assign pt_done_code = rc_fail_reg[ftag] ? MST_ST_RANGE : MST_ST_LATE_MISS;

  // PATCH POINT
  assign pt_abort = abort_now;
  assign pt_payload_sum = payload_sum_reg;
  assign pt_payload_len = len_reg[ftag];
  assign pt_session = session_reg[ftag];

endmodule
