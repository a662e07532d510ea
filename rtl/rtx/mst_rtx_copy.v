// Copy of order payload from the patch-point tap into retransmit rows.
module mst_rtx_copy #(
    parameter integer BLOCK_W = 11
) (
    input wire clk,
    input wire rst,

    // PATCH-POINT TAP
    input wire        pt_valid,
    input wire [63:0] pt_data,
    input wire        pt_first,
    input wire        pt_last,
    input wire        pt_abort,
    input wire        pt_copy,
    input wire [ 6:0] pt_payload_pos,
    input wire [ 8:0] pt_payload_len,
    input wire [ 5:0] pt_session,
    input wire [15:0] pt_payload_sum,

    // BLOCKS
    output wire               copy_want,
    input  wire               alloc_valid,
    input  wire [BLOCK_W-1:0] alloc_block,
    output wire               copy_take,
    output wire               link_wr_en,
    output wire [BLOCK_W-1:0] link_wr_addr,
    output wire [BLOCK_W-1:0] link_wr_data,

    // ROW WRITES
    output wire               row_wr_req,
    output wire [BLOCK_W+1:0] row_wr_row,
    output wire [      255:0] row_wr_data,
    input  wire               row_wr_grant,

    // RESULT, held until taken
    output reg                done_valid,
    input  wire               done_take,
    output reg                done_aborted,
    output reg  [        5:0] done_session,
    output reg  [        8:0] done_len,
    output reg  [       15:0] done_psum,
    output reg  [BLOCK_W-1:0] done_first,
    output reg  [        1:0] done_count
);

  // STREAM STATE
  reg active_reg;
  reg [5:0] word_reg;  // wire word index inside the frame
  reg [2:0] lane_reg;  // lane of payload byte 0
  reg [3:0] start_word_reg;  // wire word of payload byte 0
  reg [8:0] left_reg;  // payload bytes not yet emitted
  reg [63:0] prev_reg;
  reg flush_reg;  // the bytes left sit in prev_reg
  reg [4:0] out_index_reg;  // payload word index
  reg [5:0] session_reg;
  reg [8:0] len_reg;
  reg [15:0] psum_reg;

  // ROWS
  // Two row buffers take turns, one filling and one waiting for its write, so a full row
  // changes role in place and is never copied from one register to the other.
  reg [255:0] row_buf0_reg;
  reg [255:0] row_buf1_reg;
  reg fill_sel_reg;  // buffer being filled
  reg row_full_reg;
  reg [2:0] row_index_reg;  // row of the full buffer
  reg pend_valid_reg;
  reg [2:0] pend_index_reg;
  reg [BLOCK_W-1:0] block0_reg;
  reg [BLOCK_W-1:0] block1_reg;
  reg [1:0] taken_reg;
  reg ending_reg;  // rows of an ended frame still to write

  // ENDED FRAME
  // A frame can start while the rows of the previous one are still being written, so the
  // result of the previous frame is kept apart from the stream registers.
  reg [5:0] end_session_reg;
  reg [8:0] end_len_reg;
  reg [15:0] end_psum_reg;
  reg abort_wait_reg;  // abort result waits behind the ended frame
  reg [5:0] abort_session_reg;
  reg [8:0] abort_len_reg;

  // second result behind the one on the outputs
  reg next_valid_reg;
  reg next_aborted_reg;
  reg [5:0] next_session_reg;
  reg [8:0] next_len_reg;
  reg [15:0] next_psum_reg;
  reg [BLOCK_W-1:0] next_first_reg;
  reg [1:0] next_count_reg;

  // ALIGNMENT
  // pt_abort is the latest input of the tap and reaches every row buffer bit. The words, counts
  // and shifts of a start and of a frame in progress are formed without it, and pt_abort only
  // picks among them at the end.
  wire start_kept = pt_valid && pt_first && pt_copy;
  wire word_kept = active_reg && pt_valid;
  wire start = start_kept && !pt_abort;
  wire [5:0] word = start ? 6'd0 : word_reg;
  wire [3:0] start_word = start ? pt_payload_pos[6:3] : start_word_reg;
  wire [8:0] left = start ? pt_payload_len : left_reg;
  wire in_frame = start || (word_kept && !pt_abort);
  wire at_start_word = in_frame && word == {2'd0, start_word};
  // The first word of a frame is never past its start word, so these read registers only.
  wire past_start_kept = !start_kept && word_kept && word_reg > {2'd0, start_word_reg};
  wire past_start = past_start_kept && !pt_abort;
  wire emit_flush = flush_reg && left_reg != 9'd0;
  wire emit_data_kept = past_start_kept && left_reg != 9'd0;
  wire emit_data = emit_data_kept && !pt_abort;
  wire emit = pt_abort ? emit_flush : emit_data_kept || emit_flush;
  wire take_word_kept = start_kept ? pt_payload_pos[6:3] == 4'd0
      : word_kept && word_reg >= {2'd0, start_word_reg};
  wire take_word = take_word_kept && !pt_abort;

  // A start emits only a flush of the frame before, so its shift reads prev_reg alone.
  wire [127:0] window = emit_flush ? {64'd0, prev_reg} : {pt_data, prev_reg};
  /* verilator lint_off UNUSEDSIGNAL */  // upper half holds bytes of the next payload word
  wire [127:0] shifted_held = window >> {lane_reg, 3'b000};
  wire [127:0] shifted_start = {64'd0, prev_reg} >> {pt_payload_pos[2:0], 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] shifted = start ? shifted_start[63:0] : shifted_held[63:0];

  wire [8:0] emit_bytes = (left > 9'd8) ? 9'd8 : left;
  wire [8:0] start_bytes = (pt_payload_len > 9'd8) ? 9'd8 : pt_payload_len;
  wire [8:0] held_bytes = (left_reg > 9'd8) ? 9'd8 : left_reg;
  wire [8:0] left_after = start ? left_reg - start_bytes : left_reg - held_bytes;
  wire last_emit = emit && (start ? left_reg == start_bytes : left_reg == held_bytes);
  wire frame_end = in_frame && pt_last;
  wire abort_now = active_reg && pt_abort;

  // BLOCK NEEDED FOR THE PENDING ROW
  wire        pend_needs_block = pend_valid_reg && pend_index_reg[1:0] == 2'd0
      && taken_reg == {1'b0, pend_index_reg[2]};
  assign copy_want = pend_needs_block;
  assign copy_take = pend_needs_block && alloc_valid;

  wire [BLOCK_W-1:0] pend_block = pend_index_reg[2] ? block1_reg : block0_reg;
  wire               pend_ready = pend_valid_reg && !pend_needs_block;

  assign row_wr_req   = pend_ready;
  assign row_wr_row   = {pend_block, pend_index_reg[1:0]};
  assign row_wr_data  = fill_sel_reg ? row_buf0_reg : row_buf1_reg;
  assign link_wr_en   = copy_take && pend_index_reg[2];
  assign link_wr_addr = block0_reg;
  assign link_wr_data = alloc_block;

  // A full row must move on the cycle after it fills, before the next payload word lands
  // in it. The pending row ahead of it has had four cycles for its block and bank.
  wire pend_free = !pend_valid_reg || (pend_ready && row_wr_grant);
  wire move_row = row_full_reg && pend_free;
  wire fill_target = fill_sel_reg ^ move_row;  // a word after the move goes to the other buffer

  // RESULTS
  // An abort of a frame that started behind an ended one has no rows or blocks yet. Its
  // result follows that of the ended frame, so the sequencer sees them in frame order.
  wire abort_behind = abort_now && ending_reg;
  wire abort_alone = abort_now && !ending_reg;
  wire end_ready = ending_reg && !flush_reg && !row_full_reg && !emit && pend_free;
  wire abort_release = abort_wait_reg && !ending_reg;
  wire result_push = abort_alone || end_ready || abort_release;
  reg result_aborted;
  reg [5:0] result_session;
  reg [8:0] result_len;
  reg [15:0] result_psum;
  reg [BLOCK_W-1:0] result_first;
  reg [1:0] result_count;
  always @(*) begin
    result_aborted = 1'b1;
    result_session = abort_session_reg;
    result_len     = abort_len_reg;
    result_psum    = 16'd0;
    result_first   = {BLOCK_W{1'b0}};
    result_count   = 2'd0;
    if (abort_alone) begin
      result_session = session_reg;
      result_len     = len_reg;
      result_psum    = psum_reg;
      result_first   = (copy_take && !pend_index_reg[2]) ? alloc_block : block0_reg;
      result_count   = taken_reg + {1'b0, copy_take};
    end else if (end_ready) begin
      result_aborted = 1'b0;
      result_session = end_session_reg;
      result_len     = end_len_reg;
      result_psum    = end_psum_reg;
      result_first   = block0_reg;
      result_count   = taken_reg;
    end
  end

  wire head_free = !done_valid || (done_take && !next_valid_reg);

  always @(posedge clk) begin
    if (rst) begin
      active_reg     <= 1'b0;
      word_reg       <= 6'd0;
      lane_reg       <= 3'd0;
      start_word_reg <= 4'd0;
      left_reg       <= 9'd0;
      prev_reg       <= 64'd0;
      flush_reg      <= 1'b0;
      out_index_reg  <= 5'd0;
      session_reg    <= 6'd0;
      len_reg        <= 9'd0;
      psum_reg       <= 16'd0;
      row_buf0_reg   <= 256'd0;
      row_buf1_reg   <= 256'd0;
      fill_sel_reg   <= 1'b0;
      row_full_reg   <= 1'b0;
      row_index_reg  <= 3'd0;
      pend_valid_reg <= 1'b0;
      pend_index_reg <= 3'd0;
      block0_reg     <= {BLOCK_W{1'b0}};
      block1_reg     <= {BLOCK_W{1'b0}};
      taken_reg      <= 2'd0;
      ending_reg     <= 1'b0;
    end else begin
      // frame tracking
      if (start) begin
        active_reg     <= !pt_last;
        lane_reg       <= pt_payload_pos[2:0];
        start_word_reg <= pt_payload_pos[6:3];
        session_reg    <= pt_session;
        len_reg        <= pt_payload_len;
        out_index_reg  <= 5'd0;
      end else if (abort_now) begin
        active_reg <= 1'b0;
      end
      if (frame_end) begin
        active_reg <= 1'b0;
        ending_reg <= 1'b1;
      end
      if (in_frame) begin
        word_reg <= word + 6'd1;
      end
      if (take_word) begin
        prev_reg <= pt_data;
      end
      if (frame_end) begin
        psum_reg <= pt_payload_sum;
      end
      flush_reg <= frame_end && (at_start_word || past_start)
          && left != (emit_data ? emit_bytes : 9'd0);

      // payload words into the row
      if (emit) begin
        left_reg <= left_after;
        out_index_reg <= out_index_reg + 5'd1;
        if (fill_target) begin
          row_buf1_reg[{out_index_reg[1:0], 6'd0}+:64] <= shifted;
        end else begin
          row_buf0_reg[{out_index_reg[1:0], 6'd0}+:64] <= shifted;
        end
        if (out_index_reg[1:0] == 2'd3 || last_emit) begin
          row_full_reg  <= 1'b1;
          row_index_reg <= out_index_reg[4:2];
        end
      end else if (start) begin
        left_reg <= pt_payload_len;
      end
      if (move_row && !(emit && (out_index_reg[1:0] == 2'd3 || last_emit))) begin
        row_full_reg <= 1'b0;
      end

      // pending row and its block
      if (copy_take) begin
        taken_reg <= taken_reg + 2'd1;
        if (pend_index_reg[2]) begin
          block1_reg <= alloc_block;
        end else begin
          block0_reg <= alloc_block;
        end
      end
      if (move_row) begin
        pend_valid_reg <= 1'b1;
        fill_sel_reg   <= !fill_sel_reg;
        pend_index_reg <= row_index_reg;
      end else if (pend_ready && row_wr_grant) begin
        pend_valid_reg <= 1'b0;
      end

      // frame results
      if (abort_alone) begin
        row_full_reg   <= 1'b0;
        pend_valid_reg <= 1'b0;
        flush_reg      <= 1'b0;
        taken_reg      <= 2'd0;
      end
      if (end_ready) begin
        ending_reg <= 1'b0;
        taken_reg  <= 2'd0;
      end
    end
  end

  // RESULT QUEUE
  always @(posedge clk) begin
    if (rst) begin
      end_session_reg   <= 6'd0;
      end_len_reg       <= 9'd0;
      end_psum_reg      <= 16'd0;
      abort_wait_reg    <= 1'b0;
      abort_session_reg <= 6'd0;
      abort_len_reg     <= 9'd0;
      next_valid_reg    <= 1'b0;
      next_aborted_reg  <= 1'b0;
      next_session_reg  <= 6'd0;
      next_len_reg      <= 9'd0;
      next_psum_reg     <= 16'd0;
      next_first_reg    <= {BLOCK_W{1'b0}};
      next_count_reg    <= 2'd0;
      done_valid        <= 1'b0;
      done_aborted      <= 1'b0;
      done_session      <= 6'd0;
      done_len          <= 9'd0;
      done_psum         <= 16'd0;
      done_first        <= {BLOCK_W{1'b0}};
      done_count        <= 2'd0;
    end else begin
      if (frame_end) begin
        end_session_reg <= start ? pt_session : session_reg;
        end_len_reg     <= start ? pt_payload_len : len_reg;
        end_psum_reg    <= pt_payload_sum;
      end
      if (abort_behind) begin
        abort_wait_reg    <= 1'b1;
        abort_session_reg <= session_reg;
        abort_len_reg     <= len_reg;
      end else if (abort_release) begin
        abort_wait_reg <= 1'b0;
      end

      // two-entry queue, head on the outputs
      if (done_valid && done_take) begin
        done_valid <= next_valid_reg;
        if (next_valid_reg) begin
          done_aborted   <= next_aborted_reg;
          done_session   <= next_session_reg;
          done_len       <= next_len_reg;
          done_psum      <= next_psum_reg;
          done_first     <= next_first_reg;
          done_count     <= next_count_reg;
          next_valid_reg <= 1'b0;
        end
      end
      if (result_push && head_free) begin
        done_valid   <= 1'b1;
        done_aborted <= result_aborted;
        done_session <= result_session;
        done_len     <= result_len;
        done_psum    <= result_psum;
        done_first   <= result_first;
        done_count   <= result_count;
      end else if (result_push) begin
        next_valid_reg   <= 1'b1;
        next_aborted_reg <= result_aborted;
        next_session_reg <= result_session;
        next_len_reg     <= result_len;
        next_psum_reg    <= result_psum;
        next_first_reg   <= result_first;
        next_count_reg   <= result_count;
      end
    end
  end

endmodule
