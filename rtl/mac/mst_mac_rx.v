// 25GMII receive MAC with start lane alignment, FCS check and length checks.
module mst_mac_rx (
    input  wire        clk,
    input  wire        rst,
    // pins
    input  wire [63:0] s_mii_rx_data,
    input  wire [ 7:0] s_mii_rx_ctrl,
    // frame words
    output wire        mrx_valid,
    output wire [63:0] mrx_data,
    output wire [ 7:0] mrx_keep,
    output wire        mrx_first,
    output wire        mrx_last,
    output wire        mrx_bad
);

  `include "mst_defs.vh"

  localparam [31:0] CRC_INIT = 32'hffffffff;
  localparam [31:0] CRC_RESIDUE = 32'hdebb20e3;  // register after a good FCS, not inverted
  localparam integer COUNT_W = 12;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam integer RUNT_LIMIT = MST_MIN_FRAME + 4;  // FCS included
  localparam integer MAX_LIMIT = MST_MAX_FRAME + 4;
  localparam integer WRAP_LIMIT = (1 << COUNT_W) - 1 - 8;
  localparam [COUNT_W-1:0] RUNT_BYTES = RUNT_LIMIT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] MAX_BYTES = MAX_LIMIT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_WRAP = WRAP_LIMIT[COUNT_W-1:0];
  localparam [3:0] FULL_WORD = 4'd8;
  localparam [3:0] FCS_BYTES = 4'd4;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SKIP = 2'd1;  // lane-4 start: the SFD word is not a frame word
  localparam [1:0] ST_FRAME = 2'd2;

  // INPUT AND PREVIOUS WORD
  reg     [       63:0] in_data_reg;
  reg     [        7:0] in_ctrl_reg;
  reg     [       31:0] prev_data_reg;  // upper half of the previous word
  reg     [        3:0] prev_ctrl_reg;

  // ALIGNMENT
  reg     [        1:0] state_reg;
  reg     [        1:0] state_next;
  reg                   lane4_reg;
  reg                   lane4_next;
  reg                   first_pending_reg;
  reg                   first_pending_next;
  reg                   sfd_bad_reg;
  reg                   sfd_bad_next;
  reg                   al_valid_reg;
  reg     [       63:0] al_data_reg;
  reg     [        3:0] al_bytes_reg;
  reg                   al_first_reg;
  reg                   al_final_reg;
  reg                   al_error_reg;
  reg                   al_sfd_bad_reg;

  // CHECK AND DELAY
  reg     [       31:0] crc_reg;
  reg     [COUNT_W-1:0] count_reg;
  reg                   error_seen_reg;  // an /E/ in an earlier word of the frame
  reg                   hold_valid_reg;
  reg                   hold_flush_reg;
  reg     [       63:0] hold_data_reg;
  reg     [        3:0] hold_bytes_reg;
  reg                   hold_first_reg;
  reg                   hold_bad_reg;
  reg                   out_valid_reg;
  reg     [       63:0] out_data_reg;
  reg     [        7:0] out_keep_reg;
  reg                   out_first_reg;
  reg                   out_last_reg;
  reg                   out_bad_reg;

  integer               lane;
  integer               decode_lane;

  function [7:0] keep_of;
    input [3:0] bytes;
    begin
      keep_of = ~(8'hff << bytes);
      if (bytes >= FULL_WORD) begin
        keep_of = 8'hff;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst) begin
      in_data_reg   <= {8{MST_MII_IDLE}};
      in_ctrl_reg   <= 8'hff;
      prev_data_reg <= {4{MST_MII_IDLE}};
      prev_ctrl_reg <= 4'hf;
    end else begin
      in_data_reg   <= s_mii_rx_data;
      in_ctrl_reg   <= s_mii_rx_ctrl;
      prev_data_reg <= in_data_reg[63:32];
      prev_ctrl_reg <= in_ctrl_reg[7:4];
    end
  end

  // ---------------------------------------------------------------------------
  // START DETECTION AND LANE ALIGNMENT
  // ---------------------------------------------------------------------------

  wire        start0 = in_ctrl_reg[0] && in_data_reg[7:0] == MST_MII_START;
  wire        start4 = in_ctrl_reg[4] && in_data_reg[39:32] == MST_MII_START && !start0;
  wire        sfd0_ok = !in_ctrl_reg[7] && in_data_reg[63:56] == MST_SFD;
  wire        sfd4_ok = !in_ctrl_reg[3] && in_data_reg[31:24] == MST_SFD;
  wire [63:0] aligned_data = lane4_reg ? {in_data_reg[31:0], prev_data_reg} : in_data_reg;
  wire [ 7:0] aligned_ctrl = lane4_reg ? {in_ctrl_reg[3:0], prev_ctrl_reg} : in_ctrl_reg;

  // An /E/ is a frame byte that makes the frame bad, so the frame ends at the first other
  // control character of the word.
  reg  [ 7:0] error_lanes;
  reg  [ 7:0] term_lanes;

  always @(*) begin
    for (decode_lane = 0; decode_lane < 8; decode_lane = decode_lane + 1) begin
      error_lanes[decode_lane] = aligned_ctrl[decode_lane] &&
          aligned_data[8*decode_lane+:8] == MST_MII_ERROR;
      term_lanes[decode_lane] = aligned_ctrl[decode_lane] &&
          aligned_data[8*decode_lane+:8] == MST_MII_TERM;
    end
  end

  wire [ 7:0] end_lanes = aligned_ctrl & ~error_lanes;
  wire [ 7:0] end_first = end_lanes & (~end_lanes + 8'd1);
  wire [ 7:0] before_end = end_first - 8'd1;  // every lane when the word has no end
  wire        char_error = |(error_lanes & before_end);

  reg  [ 3:0] ctrl_lane;
  reg         ctrl_found;
  reg         term_found;
  reg         word_valid;
  reg         word_final;
  reg         word_error;
  reg         may_start;

  always @(*) begin
    // first control character of the aligned word that ends the frame
    ctrl_lane  = FULL_WORD;
    ctrl_found = 1'b0;
    for (lane = 7; lane >= 0; lane = lane - 1) begin
      if (end_lanes[lane]) begin
        ctrl_lane  = lane[3:0];
        ctrl_found = 1'b1;
      end
    end
    term_found         = |(end_first & term_lanes);

    state_next         = state_reg;
    lane4_next         = lane4_reg;
    first_pending_next = first_pending_reg;
    sfd_bad_next       = sfd_bad_reg;
    word_valid         = 1'b0;
    word_final         = 1'b0;
    word_error         = 1'b0;
    may_start          = 1'b0;

    case (state_reg)
      ST_FRAME: begin
        word_valid = 1'b1;
        first_pending_next = 1'b0;
        // A start with no /T/ before it ends the frame as bad.
        if (ctrl_found || start0 || start4) begin
          word_final = 1'b1;
          word_error = !term_found;
          state_next = ST_IDLE;
          may_start  = 1'b1;
        end
      end
      ST_SKIP: begin
        // a start inside the preamble drops the empty frame before it
        sfd_bad_next = !sfd4_ok;
        state_next   = ST_FRAME;
        may_start    = 1'b1;
      end
      default: begin
        may_start = 1'b1;
      end
    endcase

    if (may_start && start0) begin
      state_next         = ST_FRAME;
      lane4_next         = 1'b0;
      first_pending_next = 1'b1;
      sfd_bad_next       = !sfd0_ok;
    end else if (may_start && start4) begin
      state_next         = ST_SKIP;
      lane4_next         = 1'b1;
      first_pending_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= ST_IDLE;
      lane4_reg         <= 1'b0;
      first_pending_reg <= 1'b0;
      sfd_bad_reg       <= 1'b0;
      al_valid_reg      <= 1'b0;
      al_first_reg      <= 1'b0;
      al_final_reg      <= 1'b0;
      al_error_reg      <= 1'b0;
      al_sfd_bad_reg    <= 1'b0;
      al_bytes_reg      <= 4'd0;
    end else begin
      state_reg         <= state_next;
      lane4_reg         <= lane4_next;
      first_pending_reg <= first_pending_next;
      sfd_bad_reg       <= sfd_bad_next;
      al_valid_reg      <= word_valid;
      al_first_reg      <= first_pending_reg;
      al_final_reg      <= word_final;
      al_error_reg      <= word_error || char_error;
      al_sfd_bad_reg    <= sfd_bad_reg;
      al_bytes_reg      <= ctrl_lane;
    end
  end

  always @(posedge clk) begin
    al_data_reg <= aligned_data;
  end

  // ---------------------------------------------------------------------------
  // FCS AND LENGTH CHECK
  // ---------------------------------------------------------------------------

  wire [31:0] crc_word;
  wire [COUNT_W-1:0] count_base = al_first_reg ? {COUNT_W{1'b0}} : count_reg;
  wire [COUNT_W-1:0] count_sum = count_base + {{(COUNT_W - 4) {1'b0}}, al_bytes_reg};
  wire count_wrap = count_base > COUNT_WRAP;
  wire [COUNT_W-1:0] count_word = count_wrap ? COUNT_MAX : count_sum;
  wire               frame_error = al_error_reg || !al_first_reg && error_seen_reg;
  wire               frame_bad = frame_error || al_sfd_bad_reg || crc_word != CRC_RESIDUE
                               || count_word < RUNT_BYTES || count_word > MAX_BYTES;

  mst_crc32_d64 u_crc (
      .crc_in (al_first_reg ? CRC_INIT : crc_reg),
      .data   (al_data_reg),
      .keep   (keep_of(al_bytes_reg)),
      .crc_out(crc_word)
  );

  always @(posedge clk) begin
    if (rst) begin
      crc_reg        <= CRC_INIT;
      count_reg      <= {COUNT_W{1'b0}};
      error_seen_reg <= 1'b0;
    end else if (al_valid_reg) begin
      crc_reg        <= crc_word;
      count_reg      <= count_word;
      error_seen_reg <= frame_error;
    end
  end

  // ---------------------------------------------------------------------------
  // FCS STRIP
  // ---------------------------------------------------------------------------

  // One word is held back, so the four FCS bytes can be cut from whichever
  // words carry them before the word in front goes out.
  wire hold_live = hold_valid_reg && !hold_flush_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
      hold_flush_reg <= 1'b0;
      hold_first_reg <= 1'b0;
      hold_bad_reg   <= 1'b0;
      hold_bytes_reg <= 4'd0;
      out_valid_reg  <= 1'b0;
      out_first_reg  <= 1'b0;
      out_last_reg   <= 1'b0;
      out_bad_reg    <= 1'b0;
      out_keep_reg   <= 8'h00;
    end else begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      out_bad_reg   <= 1'b0;

      if (hold_flush_reg) begin
        out_valid_reg  <= 1'b1;
        out_data_reg   <= hold_data_reg;
        out_keep_reg   <= keep_of(hold_bytes_reg);
        out_first_reg  <= hold_first_reg;
        out_last_reg   <= 1'b1;
        out_bad_reg    <= hold_bad_reg;
        hold_valid_reg <= 1'b0;
        hold_flush_reg <= 1'b0;
      end

      if (al_valid_reg) begin
        if (hold_live && (!al_final_reg || al_bytes_reg > FCS_BYTES)) begin
          out_valid_reg <= 1'b1;
          out_data_reg  <= hold_data_reg;
          out_keep_reg  <= 8'hff;
          out_first_reg <= hold_first_reg;
        end

        if (!al_final_reg) begin
          hold_valid_reg <= 1'b1;
          hold_data_reg  <= al_data_reg;
          hold_bytes_reg <= FULL_WORD;
          hold_first_reg <= al_first_reg;
        end else if (al_bytes_reg > FCS_BYTES) begin
          hold_valid_reg <= 1'b1;
          hold_flush_reg <= 1'b1;
          hold_data_reg  <= al_data_reg;
          hold_bytes_reg <= al_bytes_reg - FCS_BYTES;
          hold_first_reg <= al_first_reg;
          hold_bad_reg   <= frame_bad;
        end else begin
          // a frame of four bytes or less has nothing held and is dropped
          hold_valid_reg <= 1'b0;
          if (hold_live) begin
            out_valid_reg <= 1'b1;
            out_data_reg  <= hold_data_reg;
            out_keep_reg  <= keep_of(al_bytes_reg + FCS_BYTES);
            out_first_reg <= hold_first_reg;
            out_last_reg  <= 1'b1;
            out_bad_reg   <= frame_bad;
          end
        end
      end
    end
  end

  assign mrx_valid = out_valid_reg;
  assign mrx_data  = out_data_reg;
  assign mrx_keep  = out_keep_reg;
  assign mrx_first = out_first_reg;
  assign mrx_last  = out_last_reg;
  assign mrx_bad   = out_bad_reg;

endmodule
