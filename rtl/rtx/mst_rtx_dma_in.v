// Host segment payload from the DMA into retransmit rows, with its payload sum.
module mst_rtx_dma_in #(
    parameter integer BLOCK_W = 11
) (
    input wire clk,
    input wire rst,
    input wire abandon,  // the DMA is being reset

    // DMA
    input  wire         dma_seg_valid,
    output wire         dma_seg_ready,
    input  wire [  5:0] dma_seg_session,
    input  wire [ 10:0] dma_seg_len,
    input  wire [  7:0] dma_seg_flags,
    input  wire         dma_dat_valid,
    output wire         dma_dat_ready,
    input  wire [127:0] dma_dat_data,
    input  wire         dma_dat_last,
    input  wire         dma_dat_error,   // host memory answered this beat with an error

    // SESSION RESET
    input wire       flush_stb,
    input wire [5:0] flush_session,

    // BLOCKS
    output wire [        3:0] book_count,
    input  wire               book_ok,
    output wire               book,
    output wire               unbook,
    output wire [        3:0] unbook_count,
    input  wire               alloc_valid,
    input  wire [BLOCK_W-1:0] alloc_block,
    input  wire               copy_want,
    output wire               dma_take,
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
    output reg  [        5:0] done_session,
    output reg  [       10:0] done_len,
    output reg  [        7:0] done_flags,
    output reg  [       15:0] done_psum,
    output reg  [BLOCK_W-1:0] done_first,
    output reg  [        3:0] done_count,
    output reg                done_stale     // its session was reset after the header
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ACCEPT = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;
  localparam [1:0] ST_FINISH = 2'd3;

  reg [1:0] state_reg;
  reg [5:0] session_reg;
  reg [10:0] len_reg;
  reg [7:0] flags_reg;
  reg [10:0] left_reg;  // bytes still to come
  reg [6:0] beat_reg;  // beat index inside the segment
  reg [BLOCK_W-1:0] first_reg;
  reg [BLOCK_W-1:0] block_reg;
  reg [3:0] taken_reg;
  reg [127:0] half_reg;  // first half of a row
  reg pend_valid_reg;
  reg [255:0] pend_data_reg;
  reg [BLOCK_W+1:0] pend_row_reg;
  reg sum_valid_reg;
  reg [127:0] beat_data_reg;  // masked beat, summed on the next edge
  reg [31:0] sum_reg;
  reg [1:0] fold_wait_reg;
  reg stale_reg;  // the segment in progress belongs to a reset session or read an error
  reg [3:0] booked_reg;  // blocks booked for the segment in progress
  reg [3:0] header_count_reg;  // blocks of the header on the port a cycle ago
  reg header_seen_reg;  // that header waits, and the DMA must hold it

  // SEGMENT HEADER
  // The header is checked against the free blocks a cycle before ready rises. Its block count
  // is taken from a register a cycle after the header arrives, so no path from the DMA's ports
  // runs through the booking into the free count. A header that waits must be held, so the
  // registered count still belongs to it.
  assign book = state_reg == ST_IDLE && header_seen_reg && !abandon;
  assign book_count = header_count_reg;
  assign dma_seg_ready = state_reg == ST_ACCEPT && !abandon;

  // DMA RESET
  // A segment cut by a DMA reset ends as stale, so its blocks go back to the free list, and the
  // blocks booked for it but not yet taken are given back. The count is read only with unbook,
  // so it is chosen by the state alone and the reset only flags it.
  wire abandon_accept = abandon && state_reg == ST_ACCEPT;
  wire abandon_data = abandon && state_reg == ST_DATA;
  assign unbook = abandon_accept || abandon_data;
  assign unbook_count = state_reg == ST_ACCEPT ? booked_reg : booked_reg - taken_reg;

  // BEATS
  wire need_block = beat_reg[2:0] == 3'd0;
  wire block_ok = !need_block || (alloc_valid && !copy_want);
  assign dma_dat_ready = state_reg == ST_DATA && !pend_valid_reg && block_ok && !abandon;
  wire beat = dma_dat_valid && dma_dat_ready;
  wire take_ready = state_reg == ST_DATA && !pend_valid_reg && need_block && alloc_valid
      && !copy_want;
  assign dma_take = dma_dat_valid && !abandon && take_ready;
  assign link_wr_en = dma_take && taken_reg != 4'd0;
  assign link_wr_addr = block_reg;
  assign link_wr_data = alloc_block;

  wire [BLOCK_W-1:0] beat_block = need_block ? alloc_block : block_reg;
  wire last_beat = beat && (dma_dat_last || left_reg <= 11'd16);
  wire row_done = beat && (beat_reg[0] || last_beat);

  assign row_wr_req  = pend_valid_reg;
  assign row_wr_row  = pend_row_reg;
  assign row_wr_data = pend_data_reg;

  // PAYLOAD SUM
  // Bytes past the segment length are masked. Byte 0 is the high byte of the first word.
  // The beat is registered after its mask and summed from the register, so the adder tree
  // runs in the cycle after the port and not behind it.
  reg [127:0] masked;
  reg [18:0] beat_sum;
  integer i;
  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      masked[i*8+:8] = ({7'd0, i[3:0]} < left_reg) ? dma_dat_data[i*8+:8] : 8'd0;
    end
    beat_sum = 19'd0;
    for (i = 0; i < 8; i = i + 1) begin
      beat_sum = beat_sum + {3'd0, beat_data_reg[i*16+:8], beat_data_reg[i*16+8+:8]};
    end
  end

  // SESSION RESET
  wire flush_accept = flush_stb && flush_session == dma_seg_session;
  wire flush_current = flush_stb && flush_session == session_reg;
  wire flush_done = flush_stb && flush_session == done_session;

  // data register, loaded on every edge and read only after a beat
  always @(posedge clk) begin
    beat_data_reg <= masked;
  end

  wire [16:0] fold_once = {1'b0, sum_reg[15:0]} + {1'b0, sum_reg[31:16]};
  wire [15:0] fold_twice = fold_once[15:0] + {15'd0, fold_once[16]};

  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_IDLE;
      session_reg      <= 6'd0;
      len_reg          <= 11'd0;
      flags_reg        <= 8'd0;
      left_reg         <= 11'd0;
      beat_reg         <= 7'd0;
      first_reg        <= {BLOCK_W{1'b0}};
      block_reg        <= {BLOCK_W{1'b0}};
      taken_reg        <= 4'd0;
      half_reg         <= 128'd0;
      pend_valid_reg   <= 1'b0;
      pend_data_reg    <= 256'd0;
      pend_row_reg     <= {(BLOCK_W + 2) {1'b0}};
      sum_valid_reg    <= 1'b0;
      sum_reg          <= 32'd0;
      fold_wait_reg    <= 2'd0;
      stale_reg        <= 1'b0;
      booked_reg       <= 4'd0;
      header_count_reg <= 4'd0;
      header_seen_reg  <= 1'b0;
      done_valid       <= 1'b0;
      done_stale       <= 1'b0;
      done_session     <= 6'd0;
      done_len         <= 11'd0;
      done_flags       <= 8'd0;
      done_psum        <= 16'd0;
      done_first       <= {BLOCK_W{1'b0}};
      done_count       <= 4'd0;
    end else begin
      header_count_reg <= dma_seg_len[10:7] + {3'd0, dma_seg_len[6:0] != 7'd0};
      header_seen_reg  <= dma_seg_valid && !dma_seg_ready && !abandon;

      if (done_valid && done_take) begin
        done_valid <= 1'b0;
      end
      if (pend_valid_reg && row_wr_grant) begin
        pend_valid_reg <= 1'b0;
      end
      sum_valid_reg <= beat;
      if (sum_valid_reg) begin
        sum_reg <= sum_reg + {13'd0, beat_sum};
      end
      if (flush_current || (beat && dma_dat_error)) begin
        stale_reg <= 1'b1;
      end
      if (done_valid && flush_done) begin
        done_stale <= 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (book && book_ok) begin
            state_reg  <= ST_ACCEPT;
            booked_reg <= book_count;
          end
        end
        ST_ACCEPT: begin
          if (abandon) begin
            state_reg <= ST_IDLE;
          end else begin
            state_reg <= ST_DATA;
          end
          session_reg <= dma_seg_session;
          len_reg     <= dma_seg_len;
          flags_reg   <= dma_seg_flags;
          left_reg    <= dma_seg_len;
          beat_reg    <= 7'd0;
          taken_reg   <= 4'd0;
          sum_reg     <= 32'd0;
          stale_reg   <= flush_accept;
        end
        ST_DATA: begin
          if (abandon) begin
            state_reg     <= ST_FINISH;
            fold_wait_reg <= 2'd0;
            stale_reg     <= 1'b1;
          end
          if (beat) begin
            beat_reg <= beat_reg + 7'd1;
            left_reg <= (left_reg > 11'd16) ? left_reg - 11'd16 : 11'd0;
            if (need_block) begin
              block_reg <= alloc_block;
              taken_reg <= taken_reg + 4'd1;
              if (taken_reg == 4'd0) begin
                first_reg <= alloc_block;
              end
            end
            if (!beat_reg[0]) begin
              half_reg <= dma_dat_data;
            end
            if (row_done) begin
              pend_valid_reg <= 1'b1;
              pend_data_reg  <= beat_reg[0] ? {dma_dat_data, half_reg} : {128'd0, dma_dat_data};
              pend_row_reg   <= {beat_block, beat_reg[2:1]};
            end
            if (last_beat) begin
              state_reg     <= ST_FINISH;
              fold_wait_reg <= 2'd2;
            end
          end
        end
        default: begin
          // the sum needs two more edges and the last row must be written
          if (fold_wait_reg != 2'd0) begin
            fold_wait_reg <= fold_wait_reg - 2'd1;
          end else if (!pend_valid_reg && !done_valid) begin
            done_valid   <= 1'b1;
            done_session <= session_reg;
            done_len     <= len_reg;
            done_flags   <= flags_reg;
            done_psum    <= fold_twice;
            done_first   <= first_reg;
            done_count   <= taken_reg;
            done_stale   <= stale_reg || flush_current;
            state_reg    <= ST_IDLE;
          end
        end
      endcase
    end
  end

endmodule
