// 25GMII transmit MAC with start lane choice, padding, FCS merge and error termination.
module mst_mac_tx (
    input  wire        clk,
    input  wire        rst,
    // patch point
    input  wire        s_tx_valid,
    input  wire [63:0] s_tx_data,
    input  wire [ 7:0] s_tx_keep,
    input  wire        s_tx_first,
    input  wire        s_tx_last,
    // The lane is taken from mtx_next_lane4, and the checker compares the two.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        s_tx_lane4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_tx_abort,
    // pins
    output wire [63:0] m_mii_tx_data,
    output wire [ 7:0] m_mii_tx_ctrl,
    // status
    output wire        mtx_link_ready,
    output wire        mtx_next_lane4,
    output wire        mtx_sof_stb,
    output wire        mtx_eof_stb,
    output wire        mtx_eof_good
);

  `include "mst_defs.vh"

  localparam [63:0] IDLE_DATA = {8{MST_MII_IDLE}};
  localparam [63:0] ERROR_DATA = {8{MST_MII_ERROR}};
  localparam [63:0] TERM_DATA = {{7{MST_MII_IDLE}}, MST_MII_TERM};
  localparam [63:0] START_LANE0_DATA = {MST_SFD, {6{MST_PREAMBLE}}, MST_MII_START};
  localparam [63:0] START_LANE4_DATA = {{3{MST_PREAMBLE}}, MST_MII_START, {4{MST_MII_IDLE}}};
  localparam [31:0] PREAMBLE_TAIL = {MST_SFD, {3{MST_PREAMBLE}}};
  localparam [7:0] CTRL_ALL = 8'hff;
  localparam [7:0] CTRL_NONE = 8'h00;
  localparam [7:0] START_LANE0_CTRL = 8'h01;
  localparam [7:0] START_LANE4_CTRL = 8'h1f;
  localparam [7:0] KEEP_ALL = 8'hff;
  localparam [7:0] KEEP_UPPER = 8'hf0;
  localparam [7:0] KEEP_LOWER = 8'h0f;
  localparam [31:0] CRC_INIT = 32'hffffffff;
  localparam [3:0] PAD_LAST_WORD = 4'd7;  // 60 bytes end in word 7 for both start lanes
  localparam [3:0] WORD_COUNT_MAX = 4'd8;
  localparam [4:0] IPG_BYTES = 5'd12;
  localparam [4:0] START_NEXT_WORD = 5'd12;  // lane 4 of the word after the /T/ word
  localparam [1:0] DIC_MAX = 2'd3;

  // INPUT SIDE STATE
  reg in_frame_reg;
  reg frame_lane4_reg;
  reg [3:0] word_count_reg;
  reg pad_active_reg;
  reg [3:0] pad_index_reg;

  // FIRST REGISTER
  reg [63:0] r1_data_reg;
  reg [7:0] r1_ctrl_reg;
  reg [7:0] r1_keep_reg;
  reg r1_crc_en_reg;
  reg r1_first_reg;
  reg r1_final_reg;
  reg r1_error_reg;
  reg r1_term_reg;

  // OUTPUT REGISTER AND TAIL
  reg [63:0] tx_data_reg;
  reg [7:0] tx_ctrl_reg;
  reg [31:0] crc_reg;
  reg tail_valid_reg;
  reg [63:0] tail_data_reg;
  reg [7:0] tail_ctrl_reg;

  // LINK PACING
  reg link_ready_reg;  // a first word in the next cycle is taken
  reg slot_open_reg;  // a first word in this cycle is taken
  reg last_taken_reg;  // last data word entered the first register on the previous edge
  reg next_lane4_reg;
  reg wait_reg;
  reg wait_lane4_reg;
  reg [1:0] dic_reg;
  reg sof_stb_reg;
  reg eof_stb_reg;
  reg eof_good_reg;

  // ---------------------------------------------------------------------------
  // PATCH POINT DECODE
  // ---------------------------------------------------------------------------

  wire start_take = s_tx_valid && s_tx_first && slot_open_reg && !in_frame_reg;
  // An order is decided in the cycle after its last word, so an abort there still ends the
  // frame with /E/ and the FCS held in the first register is never merged.
  wire late_kill = last_taken_reg && s_tx_abort;
  // An underrun is ended like an abort, so a frame that lost a word can never
  // leave with a good FCS.
  wire           kill = (start_take && s_tx_abort) || (in_frame_reg && (s_tx_abort || !s_tx_valid)) ||
      late_kill;
  wire take_word = (start_take || (in_frame_reg && s_tx_valid)) && !kill;
  wire take_last = take_word && s_tx_last;
  wire [3:0] word_index = start_take ? 4'd0 : word_count_reg;
  wire word_lane4 = start_take ? next_lane4_reg : frame_lane4_reg;

  reg [7:0] keep_in;
  reg [7:0] keep_fill;
  reg [7:0] keep_word;
  reg [63:0] data_word;
  integer lane;

  always @(*) begin
    keep_in = s_tx_keep;
    if (start_take && word_lane4) begin
      keep_in = s_tx_keep & KEEP_UPPER;
    end

    // lanes at and above the lowest frame byte
    keep_fill[0] = keep_in[0];
    for (lane = 1; lane < 8; lane = lane + 1) begin
      keep_fill[lane] = keep_fill[lane-1] | keep_in[lane];
    end

    keep_word = keep_in;
    if (take_last && word_index < PAD_LAST_WORD) begin
      keep_word = keep_fill;
    end else if (take_last && word_index == PAD_LAST_WORD) begin
      keep_word = keep_in | (word_lane4 ? KEEP_ALL : KEEP_LOWER);
    end

    for (lane = 0; lane < 8; lane = lane + 1) begin
      data_word[8*lane+:8] = keep_in[lane] ? s_tx_data[8*lane+:8] : 8'h00;
    end
    if (start_take && word_lane4) begin
      data_word[31:0] = PREAMBLE_TAIL;
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT SIDE AND FIRST REGISTER
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg    <= 1'b0;
      frame_lane4_reg <= 1'b0;
      word_count_reg  <= 4'd0;
      pad_active_reg  <= 1'b0;
      pad_index_reg   <= 4'd0;
      r1_data_reg     <= IDLE_DATA;
      r1_ctrl_reg     <= CTRL_ALL;
      r1_keep_reg     <= 8'h00;
      r1_crc_en_reg   <= 1'b0;
      r1_first_reg    <= 1'b0;
      r1_final_reg    <= 1'b0;
      r1_error_reg    <= 1'b0;
      r1_term_reg     <= 1'b0;
    end else begin
      r1_data_reg   <= IDLE_DATA;
      r1_ctrl_reg   <= CTRL_ALL;
      r1_keep_reg   <= 8'h00;
      r1_crc_en_reg <= 1'b0;
      r1_first_reg  <= 1'b0;
      r1_final_reg  <= 1'b0;
      r1_error_reg  <= 1'b0;
      r1_term_reg   <= 1'b0;

      if (start_take) begin
        frame_lane4_reg <= next_lane4_reg;
        word_count_reg  <= 4'd1;
      end else if (take_word && word_count_reg != WORD_COUNT_MAX) begin
        word_count_reg <= word_count_reg + 4'd1;
      end

      if (kill) begin
        in_frame_reg   <= 1'b0;
        pad_active_reg <= 1'b0;
        r1_data_reg    <= ERROR_DATA;
        r1_error_reg   <= 1'b1;
      end else if (take_word) begin
        in_frame_reg  <= !s_tx_last;
        r1_data_reg   <= data_word;
        r1_ctrl_reg   <= CTRL_NONE;
        r1_keep_reg   <= keep_word;
        r1_crc_en_reg <= 1'b1;
        r1_first_reg  <= start_take;
        r1_final_reg  <= s_tx_last && word_index >= PAD_LAST_WORD;
        if (s_tx_last && word_index < PAD_LAST_WORD) begin
          pad_active_reg <= 1'b1;
          pad_index_reg  <= word_index + 4'd1;
        end
      end else if (r1_error_reg) begin
        r1_data_reg <= TERM_DATA;
        r1_term_reg <= 1'b1;
      end else if (pad_active_reg) begin
        r1_data_reg    <= 64'd0;
        r1_ctrl_reg    <= CTRL_NONE;
        r1_keep_reg    <= KEEP_ALL;
        r1_crc_en_reg  <= 1'b1;
        pad_index_reg  <= pad_index_reg + 4'd1;
        pad_active_reg <= pad_index_reg != PAD_LAST_WORD;
        if (pad_index_reg == PAD_LAST_WORD) begin
          r1_keep_reg  <= frame_lane4_reg ? KEEP_ALL : KEEP_LOWER;
          r1_final_reg <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CRC AND FCS MERGE
  // ---------------------------------------------------------------------------

  wire [ 31:0] crc_word;
  wire [ 31:0] fcs = ~crc_word;
  reg  [  3:0] final_bytes;
  reg  [127:0] merged_data;
  reg  [ 15:0] merged_ctrl;
  reg  [  1:0] fcs_lane;
  wire [  4:0] fcs_end = {1'b0, final_bytes} + 5'd4;

  mst_crc32_d64 u_crc (
      .crc_in (r1_first_reg ? CRC_INIT : crc_reg),
      .data   (r1_data_reg),
      .keep   (r1_keep_reg),
      .crc_out(crc_word)
  );

  // The final word always holds lanes 0 to n-1, so its keep is a thermometer.
  always @(*) begin
    case (r1_keep_reg)
      8'h01:   final_bytes = 4'd1;
      8'h03:   final_bytes = 4'd2;
      8'h07:   final_bytes = 4'd3;
      8'h0f:   final_bytes = 4'd4;
      8'h1f:   final_bytes = 4'd5;
      8'h3f:   final_bytes = 4'd6;
      8'h7f:   final_bytes = 4'd7;
      default: final_bytes = 4'd8;
    endcase
  end

  always @(*) begin
    merged_data = {IDLE_DATA, IDLE_DATA};
    merged_ctrl = {CTRL_ALL, CTRL_ALL};
    for (lane = 0; lane < 16; lane = lane + 1) begin
      fcs_lane = lane[1:0] - final_bytes[1:0];
      if (lane < 8 && lane[3:0] < final_bytes) begin
        merged_data[8*lane+:8] = r1_data_reg[8*(lane&7)+:8];
        merged_ctrl[lane]      = 1'b0;
      end else if (lane[4:0] < fcs_end) begin
        merged_data[8*lane+:8] = fcs[8*fcs_lane+:8];
        merged_ctrl[lane]      = 1'b0;
      end else if (lane[4:0] == fcs_end) begin
        merged_data[8*lane+:8] = MST_MII_TERM;
        merged_ctrl[lane]      = 1'b1;
      end else begin
        merged_data[8*lane+:8] = MST_MII_IDLE;
        merged_ctrl[lane]      = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FRAME END AND START LANE
  // ---------------------------------------------------------------------------

  // Ready leads the slot by one cycle, so that a start registered from the ready cycle presents
  // its first word in the slot. The slot is planned when the final word or the /E/ word sits in
  // the first register, which is also the last cycle in which an order can be aborted, and it is
  // then always two or three cycles away.
  wire       final_spill = final_bytes >= 4'd4;
  wire       end_final = r1_final_reg && !late_kill;
  wire       end_plan = end_final || r1_error_reg;
  wire       end_next_cycle = r1_error_reg || final_spill;  // the /T/ leaves one word later
  reg  [2:0] term_lane;
  reg  [4:0] start_pos;
  reg  [1:0] dic_next;
  wire [1:0] term_mod = term_lane[1:0];
  wire [4:0] ipg_end = {2'b00, term_lane} + IPG_BYTES;
  wire       eof_now = tail_valid_reg || (end_final && !final_spill) || r1_term_reg;
  wire       eof_good = !r1_term_reg;

  always @(*) begin
    if (r1_error_reg) begin
      term_lane = 3'd0;
    end else if (final_spill) begin
      term_lane = final_bytes[2:0] - 3'd4;
    end else begin
      term_lane = final_bytes[2:0] + 3'd4;
    end

    // deficit idle count: delete up to three idles, else pad to the next start lane
    start_pos = ipg_end;
    dic_next  = dic_reg;
    if (term_mod != 2'd0) begin
      if ({1'b0, dic_reg} + {1'b0, term_mod} <= {1'b0, DIC_MAX}) begin
        start_pos = ipg_end - {3'd0, term_mod};
        dic_next  = dic_reg + term_mod;
      end else begin
        // the two-bit sum wraps, which is the subtraction of the four idles added
        start_pos = ipg_end + 5'd4 - {3'd0, term_mod};
        dic_next  = dic_reg + term_mod;
      end
    end
  end

  // The start word goes one word after the /T/ word for position 12 and two words after it
  // otherwise. Ready is raised now when the slot is two cycles away, and a cycle later when three.
  wire announce_now = end_plan && (!end_next_cycle || start_pos == START_NEXT_WORD);
  wire announce_later = end_plan && end_next_cycle && start_pos != START_NEXT_WORD;

  // ---------------------------------------------------------------------------
  // OUTPUT REGISTER
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst) begin
      tx_data_reg    <= IDLE_DATA;
      tx_ctrl_reg    <= CTRL_ALL;
      crc_reg        <= CRC_INIT;
      tail_valid_reg <= 1'b0;
      tail_data_reg  <= IDLE_DATA;
      tail_ctrl_reg  <= CTRL_ALL;
    end else begin
      tail_valid_reg <= 1'b0;
      if (r1_crc_en_reg) begin
        crc_reg <= crc_word;
      end

      if (start_take) begin
        tx_data_reg <= next_lane4_reg ? START_LANE4_DATA : START_LANE0_DATA;
        tx_ctrl_reg <= next_lane4_reg ? START_LANE4_CTRL : START_LANE0_CTRL;
      end else if (tail_valid_reg) begin
        tx_data_reg <= tail_data_reg;
        tx_ctrl_reg <= tail_ctrl_reg;
      end else if (end_final) begin
        tx_data_reg <= merged_data[63:0];
        tx_ctrl_reg <= merged_ctrl[7:0];
        if (final_spill) begin
          tail_valid_reg <= 1'b1;
          tail_data_reg  <= merged_data[127:64];
          tail_ctrl_reg  <= merged_ctrl[15:8];
        end
      end else begin
        tx_data_reg <= r1_data_reg;
        tx_ctrl_reg <= r1_ctrl_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LINK PACING
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst) begin
      link_ready_reg <= 1'b0;
      slot_open_reg  <= 1'b0;
      last_taken_reg <= 1'b0;
      next_lane4_reg <= 1'b0;
      wait_reg       <= 1'b1;
      wait_lane4_reg <= 1'b0;
      dic_reg        <= 2'd0;
      sof_stb_reg    <= 1'b0;
      eof_stb_reg    <= 1'b0;
      eof_good_reg   <= 1'b0;
    end else begin
      sof_stb_reg    <= start_take;
      eof_stb_reg    <= eof_now;
      eof_good_reg   <= eof_now && eof_good;
      last_taken_reg <= take_last;
      slot_open_reg  <= link_ready_reg && !start_take;
      wait_reg       <= 1'b0;

      if (start_take) begin
        link_ready_reg <= 1'b0;
      end else if (announce_now || wait_reg) begin
        link_ready_reg <= 1'b1;
      end

      if (announce_now) begin
        next_lane4_reg <= start_pos[2];
      end else if (wait_reg) begin
        next_lane4_reg <= wait_lane4_reg;
      end

      if (announce_later) begin
        wait_reg       <= 1'b1;
        wait_lane4_reg <= start_pos[2];
      end

      if (end_plan) begin
        dic_reg <= dic_next;
      end else if (slot_open_reg && !start_take) begin
        // A missed slot leaves a gap of at least one more word, which pays off any deficit.
        dic_reg <= 2'd0;
      end
    end
  end

  assign m_mii_tx_data  = tx_data_reg;
  assign m_mii_tx_ctrl  = tx_ctrl_reg;
  assign mtx_link_ready = link_ready_reg;
  assign mtx_next_lane4 = next_lane4_reg;
  assign mtx_sof_stb    = sof_stb_reg;
  assign mtx_eof_stb    = eof_stb_reg;
  assign mtx_eof_good   = eof_good_reg;

endmodule
