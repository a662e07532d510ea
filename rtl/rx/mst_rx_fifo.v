// Receive payload FIFO that holds segments from the parser until the host has taken them.
module mst_rx_fifo #(
    // Powers of two, with ROWS at least four times the rows of the longest segment
    parameter integer ROWS        = 512,
    parameter integer SLOTS       = 32,
    parameter integer SEGMENT_MAX = 2047  // bytes of trim and length together, 32 or more
) (
    input wire clk,
    input wire rst,
    input wire rst_bus, // the DMA's reset, which rewinds the read position

    // PARSER WRITES
    input  wire                                     prs_rxf_wr_valid,
    input  wire [$clog2((SEGMENT_MAX+31)/32+1)-1:0] prs_rxf_wr_offset,
    input  wire [                            255:0] prs_rxf_wr_data,
    output wire [                   $clog2(ROWS):0] rxf_free_rows,
    input  wire                                     prs_rxf_alloc_valid,
    input  wire [$clog2((SEGMENT_MAX+31)/32+1)-1:0] prs_rxf_alloc_rows,
    output wire                                     rxf_slot_free,
    output wire [                $clog2(SLOTS)-1:0] rxf_alloc_slot,
    input  wire                                     prs_rxf_pub_valid,
    input  wire [                $clog2(SLOTS)-1:0] prs_rxf_pub_slot,
    input  wire                                     prs_rxf_pub_keep,
    input  wire [                              5:0] prs_rxf_pub_session,

    // ENGINE DECISIONS
    input wire                             eng_rxc_valid,
    input wire [          $clog2(SLOTS):0] eng_rxc_handle,      // top bit set for no slot
    input wire                             eng_rxc_commit,
    input wire [$clog2(SEGMENT_MAX+1)-1:0] eng_rxc_trim_front,
    input wire [$clog2(SEGMENT_MAX+1)-1:0] eng_rxc_len,
    input wire [                     31:0] eng_rxc_seq,

    // C2H STREAM
    output wire rxf_c2h_valid,
    input wire rxf_c2h_ready,
    output wire [127:0] rxf_c2h_data,
    output wire [15:0] rxf_c2h_keep,
    output wire rxf_c2h_last,
    output wire [5:0] rxf_c2h_session,
    output wire [$clog2(SEGMENT_MAX+1)-1:0] rxf_c2h_len,
    output wire [31:0] rxf_c2h_seq,

    // DMA PROGRESS
    input wire dma_rxf_release  // header write of the oldest entry answered
);

  localparam integer ROW_W = $clog2(ROWS);
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer LEN_W = $clog2(SEGMENT_MAX + 1);
  localparam integer SEG_ROWS_W = $clog2((SEGMENT_MAX + 31) / 32 + 1);
  localparam integer PTR_W = ROW_W + 1;
  localparam integer SLOT_PTR_W = SLOT_W + 1;
  localparam integer TRIM_ROW_W = LEN_W - 5;
  localparam integer DATA_W = 256;
  localparam integer HALF_W = 128;
  localparam integer ROW_QUEUE_DEPTH = 4;
  localparam integer DESC_DEPTH = 4;
  localparam integer DESC_W = LEN_W + 4 + 6 + 32;
  localparam [PTR_W-1:0] ROWS_TOTAL = ROWS[PTR_W-1:0];
  localparam [SLOT_PTR_W-1:0] SLOTS_TOTAL = SLOTS[SLOT_PTR_W-1:0];
  localparam [LEN_W-1:0] BEAT_BYTES = 16;

  // POSITIONS
  // Slots and rows are written at the alloc position, read at the read position and given
  // back at the release position, in that order around the ring.
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] read_row_reg;
  reg [PTR_W-1:0] read_row_next;
  reg [PTR_W-1:0] release_row_reg;
  reg [PTR_W-1:0] release_row_next;
  reg [PTR_W-1:0] free_rows_reg;
  reg [SLOT_PTR_W-1:0] alloc_ptr_reg;
  reg [SLOT_PTR_W-1:0] read_ptr_reg;
  reg [SLOT_PTR_W-1:0] read_ptr_next;
  reg [SLOT_PTR_W-1:0] release_ptr_reg;
  reg [SLOT_PTR_W-1:0] release_ptr_next;
  reg slot_free_reg;
  reg [SLOT_PTR_W-1:0] answered_reg;  // entries answered by the DMA and not yet released
  reg rewind_wait_reg;  // a bus reset waits for the answered entries to be released

  wire [     PTR_W-1:0] wr_ptr_next = prs_rxf_alloc_valid ?
      wr_ptr_reg + {{(PTR_W - SEG_ROWS_W) {1'b0}}, prs_rxf_alloc_rows} : wr_ptr_reg;
  wire [SLOT_PTR_W-1:0] alloc_ptr_next = alloc_ptr_reg + {{SLOT_W{1'b0}}, prs_rxf_alloc_valid};

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg      <= {PTR_W{1'b0}};
      read_row_reg    <= {PTR_W{1'b0}};
      release_row_reg <= {PTR_W{1'b0}};
      free_rows_reg   <= ROWS_TOTAL;
      alloc_ptr_reg   <= {SLOT_PTR_W{1'b0}};
      read_ptr_reg    <= {SLOT_PTR_W{1'b0}};
      release_ptr_reg <= {SLOT_PTR_W{1'b0}};
      slot_free_reg   <= 1'b1;
    end else begin
      wr_ptr_reg      <= wr_ptr_next;
      read_row_reg    <= read_row_next;
      release_row_reg <= release_row_next;
      free_rows_reg   <= ROWS_TOTAL - (wr_ptr_next - release_row_next);
      alloc_ptr_reg   <= alloc_ptr_next;
      read_ptr_reg    <= read_ptr_next;
      release_ptr_reg <= release_ptr_next;
      slot_free_reg   <= (alloc_ptr_next - release_ptr_next) < SLOTS_TOTAL;
    end
  end

  assign rxf_free_rows  = free_rows_reg;
  assign rxf_slot_free  = slot_free_reg;
  assign rxf_alloc_slot = alloc_ptr_reg[SLOT_W-1:0];

  // SLOTS
  reg  [ PTR_W-1:0] slot_end_reg                                             [0:SLOTS-1];
  reg  [       5:0] slot_session_reg                                         [0:SLOTS-1];
  reg  [ SLOTS-1:0] slot_decided_reg;
  reg  [ SLOTS-1:0] slot_deliver_reg;
  reg  [ LEN_W-1:0] slot_trim_reg                                            [0:SLOTS-1];
  reg  [ LEN_W-1:0] slot_len_reg                                             [0:SLOTS-1];
  reg  [      31:0] slot_seq_reg                                             [0:SLOTS-1];

  wire [SLOT_W-1:0] alloc_slot = alloc_ptr_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] read_slot = read_ptr_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] release_slot = release_ptr_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] decision_slot = eng_rxc_handle[SLOT_W-1:0];
  wire              decision_take = eng_rxc_valid && !eng_rxc_handle[SLOT_W];

  always @(posedge clk) begin
    if (rst) begin
      slot_decided_reg <= {SLOTS{1'b0}};
    end else begin
      if (prs_rxf_alloc_valid) begin
        slot_decided_reg[alloc_slot] <= 1'b0;
      end
      if (prs_rxf_pub_valid && !prs_rxf_pub_keep) begin
        slot_decided_reg[prs_rxf_pub_slot] <= 1'b1;
      end
      if (decision_take) begin
        slot_decided_reg[decision_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (prs_rxf_alloc_valid) begin
      slot_end_reg[alloc_slot] <= wr_ptr_next;
    end
    if (prs_rxf_pub_valid) begin
      slot_session_reg[prs_rxf_pub_slot] <= prs_rxf_pub_session;
      if (!prs_rxf_pub_keep) begin
        slot_deliver_reg[prs_rxf_pub_slot] <= 1'b0;
      end
    end
    if (decision_take) begin
      slot_deliver_reg[decision_slot] <= eng_rxc_commit && (eng_rxc_len != {LEN_W{1'b0}});
      slot_trim_reg[decision_slot]    <= eng_rxc_trim_front;
      slot_len_reg[decision_slot]     <= eng_rxc_len;
      slot_seq_reg[decision_slot]     <= eng_rxc_seq;
    end
  end

  // QUEUE STATUS
  // The row queue is never pushed beyond its depth because reads are issued
  // against its count, and the bound checker proves both readies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire row_queue_ready;
  wire desc_ready;
  wire [2:0] row_queue_free;
  wire [2:0] desc_free;
  /* verilator lint_on UNUSEDSIGNAL */

  // RELEASE
  // An entry that is delivered keeps its rows and slot until the DMA reports that its header
  // write was answered, because a bus reset before then has it read again. Reports come in
  // entry order and are counted here, so a discarded entry at the release position can be
  // passed over while the next report waits.
  wire release_held = release_ptr_reg != read_ptr_reg;
  wire release_deliver = slot_deliver_reg[release_slot];
  wire release_pass = release_held && !release_deliver;
  wire release_entry = release_held && release_deliver && (answered_reg != {SLOT_PTR_W{1'b0}});
  wire release_any = release_pass || release_entry;

  always @(*) begin
    release_ptr_next = release_ptr_reg;
    release_row_next = release_row_reg;
    if (release_any) begin
      release_ptr_next = release_ptr_reg + 1'b1;
      release_row_next = slot_end_reg[release_slot];
    end
  end

  // REWIND
  // A bus reset returns the read position to the release position once every answered entry
  // has been released, so no entry that RX_PROD covered is read again. Reads stop meanwhile.
  wire rewind_want = rst_bus || rewind_wait_reg;
  wire rewind = rewind_want && (answered_reg == {SLOT_PTR_W{1'b0}});
  wire flush = rst || rst_bus;

  always @(posedge clk) begin
    if (rst) begin
      answered_reg    <= {SLOT_PTR_W{1'b0}};
      rewind_wait_reg <= 1'b0;
    end else begin
      answered_reg    <= answered_reg + {{SLOT_W{1'b0}}, dma_rxf_release} -
          {{SLOT_W{1'b0}}, release_entry};
      rewind_wait_reg <= rewind_want && !rewind;
    end
  end

  // READ ISSUE
  // The entry at the read position is read row by row, or passed over if it is not delivered.
  reg issue_active_reg;
  reg [PTR_W-1:0] issue_row_reg;
  reg [PTR_W-1:0] issue_last_row_reg;
  reg issue_first_odd_reg;
  reg issue_last_odd_reg;
  reg issue_first_row_reg;
  reg [PTR_W-1:0] issue_end_reg;
  reg inflight_reg;
  reg inflight_lo_reg;
  reg inflight_hi_reg;

  wire row_queue_valid;
  wire [DATA_W+1:0] row_queue_data;
  wire [2:0] row_queue_count;
  wire row_pop;
  wire desc_valid;
  wire [DESC_W-1:0] desc_data;
  wire desc_pop;
  wire [2:0] desc_count;

  wire read_waiting = !rewind_want && (read_ptr_reg != alloc_ptr_reg) &&
      slot_decided_reg[read_slot];
  wire read_start = !issue_active_reg && read_waiting && slot_deliver_reg[read_slot] &&
      (desc_count < DESC_DEPTH[2:0]);
  wire read_pass = !issue_active_reg && read_waiting && !slot_deliver_reg[read_slot];
  wire [LEN_W-1:0] read_trim = slot_trim_reg[read_slot];
  wire [LEN_W-1:0] read_len = slot_len_reg[read_slot];
  // Only the row and half of the last byte are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEN_W-1:0] read_final = read_trim + read_len - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PTR_W-1:0] first_row_offset = {{(PTR_W - TRIM_ROW_W) {1'b0}}, read_trim[LEN_W-1:5]};
  wire [PTR_W-1:0] last_row_offset = {{(PTR_W - TRIM_ROW_W) {1'b0}}, read_final[LEN_W-1:5]};

  // BANK SHARING
  // Rows alternate between two one-port banks. The parser cannot wait, so its write takes
  // the bank and a read of that bank is issued on a later edge.
  wire [ROW_W-1:0] write_row = wr_ptr_reg[ROW_W-1:0] +
      {{(ROW_W - SEG_ROWS_W) {1'b0}}, prs_rxf_wr_offset};
  wire bank_busy = prs_rxf_wr_valid && (write_row[0] == issue_row_reg[0]);

  wire issue_now = issue_active_reg && !bank_busy &&
      ({1'b0, row_queue_count} + {3'd0, inflight_reg} < ROW_QUEUE_DEPTH[3:0]);
  wire issue_last = issue_now && (issue_row_reg == issue_last_row_reg);

  always @(*) begin
    read_ptr_next = read_ptr_reg;
    read_row_next = read_row_reg;
    if (rewind) begin
      read_ptr_next = release_ptr_next;
      read_row_next = release_row_next;
    end else if (read_pass) begin
      read_ptr_next = read_ptr_reg + 1'b1;
      read_row_next = slot_end_reg[read_slot];
    end else if (issue_last && !rewind_want) begin
      read_ptr_next = read_ptr_reg + 1'b1;
      read_row_next = issue_end_reg;
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      issue_active_reg <= 1'b0;
      inflight_reg     <= 1'b0;
    end else begin
      inflight_reg <= issue_now;
      if (read_start) begin
        issue_active_reg <= 1'b1;
      end else if (issue_last) begin
        issue_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_start) begin
      issue_row_reg       <= read_row_reg + first_row_offset;
      issue_last_row_reg  <= read_row_reg + last_row_offset;
      issue_first_odd_reg <= read_trim[4];
      issue_last_odd_reg  <= read_final[4];
      issue_first_row_reg <= 1'b1;
      issue_end_reg       <= slot_end_reg[read_slot];
    end else if (issue_now) begin
      issue_row_reg       <= issue_row_reg + 1'b1;
      issue_first_row_reg <= 1'b0;
    end
    if (issue_now) begin
      inflight_lo_reg <= !(issue_first_row_reg && issue_first_odd_reg);
      inflight_hi_reg <= !(issue_last && !issue_last_odd_reg);
    end
  end

  // PAYLOAD RAM
  wire [DATA_W-1:0] ram_rd_data;

  mst_ram_banked #(
      .WIDTH(DATA_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (prs_rxf_wr_valid),
      .wr_addr(write_row),
      .wr_data(prs_rxf_wr_data),
      .rd_en  (issue_now),
      .rd_addr(issue_row_reg[ROW_W-1:0]),
      .rd_data(ram_rd_data)
  );

  // ROW AND SEGMENT QUEUES
  mst_fifo #(
      .WIDTH(DATA_W + 2),
      .DEPTH(ROW_QUEUE_DEPTH)
  ) u_row_queue (
      .clk    (clk),
      .rst    (flush),
      .s_valid(inflight_reg),
      .s_ready(row_queue_ready),
      .s_data ({inflight_hi_reg, inflight_lo_reg, ram_rd_data}),
      .m_valid(row_queue_valid),
      .m_ready(row_pop),
      .m_data (row_queue_data),
      .count  (row_queue_count),
      .free   (row_queue_free)
  );

  mst_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_queue (
      .clk    (clk),
      .rst    (flush),
      .s_valid(read_start),
      .s_ready(desc_ready),
      .s_data ({read_len, read_trim[3:0], slot_session_reg[read_slot], slot_seq_reg[read_slot]}),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data (desc_data),
      .count  (desc_count),
      .free   (desc_free)
  );

  // BEAT ALIGNMENT
  // Beat b carries segment bytes trim + 16b onwards, taken from two
  // consecutive halves shifted by the low four bits of the trim.
  wire [LEN_W-1:0] desc_len = desc_data[DESC_W-1-:LEN_W];
  wire [3:0] desc_shift = desc_data[4+6+32-1-:4];
  wire [5:0] desc_session = desc_data[6+32-1-:6];
  wire [31:0] desc_seq = desc_data[31:0];

  reg lo_taken_reg;
  reg hold_valid_reg;
  reg [HALF_W-1:0] hold_reg;
  reg seg_started_reg;
  reg [LEN_W-1:0] rem_reg;

  wire entry_lo = row_queue_data[DATA_W];
  wire entry_hi = row_queue_data[DATA_W+1];
  wire take_lo = entry_lo && !lo_taken_reg;
  wire [HALF_W-1:0] half = take_lo ? row_queue_data[HALF_W-1:0] : row_queue_data[DATA_W-1:HALF_W];
  wire half_avail = row_queue_valid;
  wire half_ends_entry = take_lo ? !entry_hi : 1'b1;

  reg out_valid_reg;
  reg [HALF_W-1:0] out_data_reg;
  reg [15:0] out_keep_reg;
  reg out_last_reg;
  reg [5:0] out_session_reg;
  reg [LEN_W-1:0] out_len_reg;
  reg [31:0] out_seq_reg;

  wire can_load = !out_valid_reg || rxf_c2h_ready;
  wire [LEN_W-1:0] rem = seg_started_reg ? rem_reg : desc_len;
  wire last_beat = (rem <= BEAT_BYTES);
  wire [4:0] beat_bytes = last_beat ? rem[4:0] : 5'd16;
  wire needs_next = ({1'b0, desc_shift} + beat_bytes) > 5'd16;
  wire [2*HALF_W-1:0] window = {needs_next ? half : {HALF_W{1'b0}}, hold_reg};
  reg [HALF_W-1:0] beat_data;
  integer beat_byte;

  always @(*) begin
    for (beat_byte = 0; beat_byte < 16; beat_byte = beat_byte + 1) begin
      beat_data[beat_byte*8+:8] = window[{beat_byte[4:0]+{1'b0, desc_shift}, 3'b000}+:8];
    end
  end
  wire step = can_load && desc_valid;
  wire fill_hold = step && !hold_valid_reg && half_avail;
  wire emit = step && hold_valid_reg && (!needs_next || half_avail);
  wire pop_half = fill_hold || (emit && needs_next) || (emit && !last_beat && !needs_next &&
      half_avail);

  assign row_pop  = pop_half && half_ends_entry;
  assign desc_pop = emit && last_beat;

  always @(posedge clk) begin
    if (flush) begin
      lo_taken_reg    <= 1'b0;
      hold_valid_reg  <= 1'b0;
      seg_started_reg <= 1'b0;
    end else begin
      if (pop_half) begin
        lo_taken_reg <= take_lo && entry_hi;
      end
      if (fill_hold) begin
        hold_valid_reg <= 1'b1;
      end else if (emit) begin
        hold_valid_reg <= !last_beat && (needs_next || half_avail);
      end
      if (emit) begin
        seg_started_reg <= !last_beat;
      end
    end
  end

  always @(posedge clk) begin
    if (pop_half) begin
      hold_reg <= half;
    end
    if (emit) begin
      rem_reg <= rem - BEAT_BYTES;
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      out_valid_reg <= 1'b0;
    end else if (can_load) begin
      out_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      out_data_reg    <= beat_data;
      out_keep_reg    <= last_beat ? ~(16'hffff << beat_bytes) : 16'hffff;
      out_last_reg    <= last_beat;
      out_session_reg <= desc_session;
      out_len_reg     <= desc_len;
      out_seq_reg     <= desc_seq;
    end
  end

  assign rxf_c2h_valid   = out_valid_reg;
  assign rxf_c2h_data    = out_data_reg;
  assign rxf_c2h_keep    = out_keep_reg;
  assign rxf_c2h_last    = out_last_reg;
  assign rxf_c2h_session = out_session_reg;
  assign rxf_c2h_len     = out_len_reg;
  assign rxf_c2h_seq     = out_seq_reg;

endmodule
