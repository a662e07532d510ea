module mst_rx_fifo_formal #(
    parameter integer ROWS = 128,
    parameter integer SLOTS = 2,
    parameter integer SEGMENT_MAX = 2047,
    parameter integer SEGMENT_LIMIT = 1460,  // trim and length of a committed range
    parameter integer ENTRIES = 8,  // allocations the harness remembers, a power of two
    parameter integer SEQ_W = 4,  // low sequence bits the engine may set
    parameter integer BEAT_CHECKS = 1,  // C2H beats against the records
    parameter integer BYTE_CHECKS = 1,  // the kept byte in its beat
    parameter integer HELPERS = 0  // invariants of the read pipeline for the induction
) (
    input wire                                     clk,
    input wire                                     rst,
    input wire                                     rst_bus,
    input wire                                     prs_rxf_wr_valid,
    input wire [$clog2((SEGMENT_MAX+31)/32+1)-1:0] prs_rxf_wr_offset,
    input wire [                            255:0] prs_rxf_wr_data,
    input wire                                     prs_rxf_alloc_valid,
    input wire [$clog2((SEGMENT_MAX+31)/32+1)-1:0] prs_rxf_alloc_rows,
    input wire                                     prs_rxf_pub_valid,
    input wire [                $clog2(SLOTS)-1:0] prs_rxf_pub_slot,
    input wire                                     prs_rxf_pub_keep,
    input wire [                              5:0] prs_rxf_pub_session,
    input wire                                     eng_rxc_valid,
    input wire [                  $clog2(SLOTS):0] eng_rxc_handle,
    input wire                                     eng_rxc_commit,
    input wire [        $clog2(SEGMENT_MAX+1)-1:0] eng_rxc_trim_front,
    input wire [        $clog2(SEGMENT_MAX+1)-1:0] eng_rxc_len,
    input wire [                             31:0] eng_rxc_seq,
    input wire                                     rxf_c2h_ready,
    input wire                                     dma_rxf_release
);

  localparam integer ROW_W = $clog2(ROWS);
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer LEN_W = $clog2(SEGMENT_MAX + 1);
  localparam integer SEG_ROWS_W = $clog2((SEGMENT_MAX + 31) / 32 + 1);
  localparam integer ENTRY_W = $clog2(ENTRIES);
  localparam integer INDEX_W = SEG_ROWS_W + 5 > LEN_W + 1 ? SEG_ROWS_W + 5 : LEN_W + 1;
  localparam integer BEAT_W = LEN_W - 4;

  wire [        ROW_W:0] rxf_free_rows;
  wire                   rxf_slot_free;
  wire [     SLOT_W-1:0] rxf_alloc_slot;
  wire                   rxf_c2h_valid;
  wire [          127:0] rxf_c2h_data;
  wire [           15:0] rxf_c2h_keep;
  wire                   rxf_c2h_last;
  wire [            5:0] rxf_c2h_session;
  wire [      LEN_W-1:0] rxf_c2h_len;
  wire [           31:0] rxf_c2h_seq;

  mst_rx_fifo #(
      .ROWS       (ROWS),
      .SLOTS      (SLOTS),
      .SEGMENT_MAX(SEGMENT_MAX)
  ) dut (.*);

  reg past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  // ALLOCATION RECORDS
  reg [ENTRY_W:0] alloc_n = 0;
  reg [ENTRY_W:0] read_n = 0;
  reg [ENTRY_W:0] retire_n = 0;
  reg [ENTRY_W:0] out_n = 0;
  reg [ROW_W:0] wr_base = 0;
  reg [ROW_W:0] used_rows = 0;

  reg [ROW_W:0] e_base[0:ENTRIES-1];
  reg [SEG_ROWS_W-1:0] e_rows[0:ENTRIES-1];
  reg [ENTRIES-1:0] e_pub = 0;
  reg [ENTRIES-1:0] e_decided = 0;
  reg [ENTRIES-1:0] e_deliver = 0;
  reg [ENTRIES-1:0] e_sent = 0;  // every beat taken since the last bus reset
  reg [ENTRIES-1:0] e_answered = 0;
  reg [LEN_W-1:0] e_trim[0:ENTRIES-1];
  reg [LEN_W-1:0] e_len[0:ENTRIES-1];
  reg [SEQ_W-1:0] e_seq[0:ENTRIES-1];
  reg [1:0] e_session[0:ENTRIES-1];
  reg [ENTRIES-1:0] e_has_track = 0;
  reg [INDEX_W-1:0] e_track_index[0:ENTRIES-1];
  reg [7:0] e_track_byte[0:ENTRIES-1];

  // latest allocation of a slot
  function automatic [ENTRY_W:0] latest(input [ENTRY_W:0] next, input [SLOT_W-1:0] slot);
    reg [ENTRY_W:0] back;
    begin
      back   = (next - 1'b1 - {{(ENTRY_W + 1 - SLOT_W) {1'b0}}, slot}) & (SLOTS - 1);
      latest = next - 1'b1 - back;
    end
  endfunction

  wire [ENTRY_W:0] pub_n = latest(alloc_n, prs_rxf_pub_slot[SLOT_W-1:0]);
  wire [ENTRY_W:0] dec_n = latest(alloc_n, eng_rxc_handle[SLOT_W-1:0]);
  wire [ENTRY_W-1:0] pub_e = pub_n[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] dec_e = dec_n[ENTRY_W-1:0];
  wire pub_live = (pub_n - retire_n) < (alloc_n - retire_n);
  wire dec_live = (dec_n - retire_n) < (alloc_n - retire_n);
  wire decide = eng_rxc_valid && !eng_rxc_handle[SLOT_W];

  // The DMA answers the oldest delivered entry not yet answered, once it has been taken whole.
  reg [ENTRY_W:0] answer_n;
  reg answer_known;
  integer a;
  always @(*) begin
    answer_n = retire_n;
    answer_known = 1'b0;
    for (a = 0; a < ENTRIES; a = a + 1) begin
      if (!answer_known && answer_n != alloc_n) begin
        if (e_deliver[answer_n[ENTRY_W-1:0]] && !e_answered[answer_n[ENTRY_W-1:0]])
          answer_known = 1'b1;
        else answer_n = answer_n + 1'b1;
      end
    end
  end
  wire [ENTRY_W-1:0] answer_e = answer_n[ENTRY_W-1:0];

  // TRACKED BYTE
  wire [ROW_W-1:0] track_addr = dut.u_ram.track_addr;
  wire [4:0] track_lane = dut.u_ram.track_lane;
  wire [ROW_W-1:0] wr_row = wr_base[ROW_W-1:0] + prs_rxf_wr_offset;
  wire track_write = prs_rxf_wr_valid && wr_row == track_addr;
  wire [7:0] write_byte = prs_rxf_wr_data[{track_lane, 3'b000}+:8];
  wire [7:0] track_value = dut.u_ram.track_byte;
  wire [ROW_W-1:0] track_rel = track_addr - wr_base[ROW_W-1:0];

  // ENVIRONMENT
  always @(*) begin
    if (!past_valid) assume (rst);
    if (past_valid) begin
      assume (dut.u_ram.track_addr == dut.u_ram.track_addr_reg);
      assume (dut.u_ram.track_lane == dut.u_ram.track_lane_reg);
    end
    if (prs_rxf_wr_valid) assume (prs_rxf_wr_offset < rxf_free_rows);
    if (prs_rxf_alloc_valid) assume (rxf_slot_free && prs_rxf_alloc_rows <= rxf_free_rows);
    if (prs_rxf_pub_valid) begin
      assume (pub_live && !e_pub[pub_e] && !e_decided[pub_e]);
    end
    if (dma_rxf_release) begin
      assume (!rst_bus && answer_known && e_sent[answer_e]);
      assume (answer_n - retire_n < read_n - retire_n);
    end
    if (rst_bus) assume (!rxf_c2h_ready);
    if (decide) begin
      assume (dec_live && e_pub[dec_e] && !e_decided[dec_e]);
      // A segment payload is at most SEGMENT_LIMIT bytes, and the unit sums trim and length in
      // LEN_W bits.
      if (eng_rxc_commit && eng_rxc_len != 0) begin
        assume ({1'b0, eng_rxc_trim_front} + {1'b0, eng_rxc_len} <= {e_rows[dec_e], 5'd0});
        assume ({1'b0, eng_rxc_trim_front} + {1'b0, eng_rxc_len} <= SEGMENT_LIMIT);
      end
    end
    assume (eng_rxc_seq[31:SEQ_W] == 0);
    assume (prs_rxf_pub_session[5:2] == 0);
  end

  // RECORD UPDATES
  wire retire = dut.release_ptr_next != dut.release_ptr_reg;
  wire read_step = dut.read_ptr_next != dut.read_ptr_reg && !dut.rewind;
  wire [ENTRY_W-1:0] read_e = read_n[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] retire_e = retire_n[ENTRY_W-1:0];
  wire beat = rxf_c2h_valid && rxf_c2h_ready;
  wire [ENTRY_W:0] live_count = alloc_n - retire_n;
  wire [ENTRY_W:0] kept_count = alloc_n - out_n;
  wire [ENTRIES-1:0] alloc_bit = prs_rxf_alloc_valid ? ENTRIES'(1) << alloc_n[ENTRY_W-1:0] : 0;
  reg [BEAT_W-1:0] out_beat = 0;

  // Discarded allocations ahead of the output are passed over, as the head does.
  reg [ENTRY_W:0] exp_n;
  integer k;
  always @(*) begin
    exp_n = out_n;
    for (k = 0; k < ENTRIES; k = k + 1) begin
      if (exp_n != alloc_n && e_decided[exp_n[ENTRY_W-1:0]] && !e_deliver[exp_n[ENTRY_W-1:0]])
        exp_n = exp_n + 1'b1;
    end
  end
  wire [ENTRY_W-1:0] exp_e = exp_n[ENTRY_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      alloc_n   <= 0;
      read_n    <= 0;
      retire_n  <= 0;
      out_n     <= 0;
      wr_base   <= 0;
      used_rows <= 0;
      out_beat  <= 0;
      e_pub     <= 0;
      e_decided <= 0;
      e_deliver <= 0;
      e_sent    <= 0;
      e_answered <= 0;
    end else begin
      if (prs_rxf_alloc_valid) begin
        e_base[alloc_n[ENTRY_W-1:0]] <= wr_base;
        e_rows[alloc_n[ENTRY_W-1:0]] <= prs_rxf_alloc_rows;
        e_pub[alloc_n[ENTRY_W-1:0]] <= 1'b0;
        e_decided[alloc_n[ENTRY_W-1:0]] <= 1'b0;
        e_deliver[alloc_n[ENTRY_W-1:0]] <= 1'b0;
        e_sent[alloc_n[ENTRY_W-1:0]] <= 1'b0;
        e_answered[alloc_n[ENTRY_W-1:0]] <= 1'b0;
        e_has_track[alloc_n[ENTRY_W-1:0]] <= track_rel < prs_rxf_alloc_rows;
        e_track_index[alloc_n[ENTRY_W-1:0]] <= INDEX_W'({track_rel[SEG_ROWS_W-1:0], track_lane});
        e_track_byte[alloc_n[ENTRY_W-1:0]] <= track_write ? write_byte : track_value;
        alloc_n <= alloc_n + 1'b1;
        wr_base <= wr_base + prs_rxf_alloc_rows;
      end
      if (prs_rxf_pub_valid) begin
        e_session[pub_e] <= prs_rxf_pub_session[1:0];
        if (prs_rxf_pub_keep) begin
          e_pub[pub_e] <= 1'b1;
        end else begin
          e_decided[pub_e] <= 1'b1;
          e_deliver[pub_e] <= 1'b0;
        end
      end
      if (decide) begin
        e_decided[dec_e] <= 1'b1;
        e_deliver[dec_e] <= eng_rxc_commit && eng_rxc_len != 0;
        e_trim[dec_e]    <= eng_rxc_trim_front;
        e_len[dec_e]     <= eng_rxc_len;
        e_seq[dec_e]     <= eng_rxc_seq[SEQ_W-1:0];
      end
      if (dma_rxf_release) e_answered[answer_e] <= 1'b1;
      if (retire) retire_n <= retire_n + 1'b1;
      if (dut.rewind) read_n <= retire_n + retire;
      else if (read_step) read_n <= read_n + 1'b1;
      used_rows <= used_rows + (prs_rxf_alloc_valid ? prs_rxf_alloc_rows : 0) -
          (retire ? e_rows[retire_e] : 0);
      // A bus reset forgets the beats of every entry not yet answered. It can meet an allocation,
      // whose bit must stay clear.
      if (rst_bus) begin
        e_sent   <= e_sent & e_answered & ~alloc_bit;
        out_beat <= 0;
      end else if (beat && rxf_c2h_last) begin
        e_sent[exp_e] <= 1'b1;
        out_beat <= 0;
      end else if (beat) begin
        out_beat <= out_beat + 1'b1;
      end
      if (dut.rewind) out_n <= retire_n + retire;
      else if (beat && rxf_c2h_last) out_n <= exp_n + 1'b1;
      else out_n <= exp_n;
    end
  end

  // EXPECTED BEAT
  wire [LEN_W-1:0] exp_len = e_len[exp_e];
  wire [LEN_W-1:0] exp_last_beat = (exp_len - 1'b1) >> 4;
  wire exp_last = out_beat == exp_last_beat;
  wire [LEN_W-1:0] exp_rem = exp_len - {out_beat, 4'd0};
  wire [15:0] exp_keep = exp_last ? ~(16'hffff << exp_rem[4:0]) : 16'hffff;
  wire [INDEX_W-1:0] exp_trim = INDEX_W'(e_trim[exp_e]);
  wire [INDEX_W-1:0] track_offset = e_track_index[exp_e] - exp_trim;
  wire track_in_beat = e_has_track[exp_e] && e_track_index[exp_e] >= exp_trim &&
      e_track_index[exp_e] < exp_trim + INDEX_W'(exp_len) &&
      track_offset[INDEX_W-1:4] == INDEX_W'(out_beat);
  wire [7:0] beat_byte = rxf_c2h_data[{track_offset[3:0], 3'b000}+:8];

  // PROPERTIES
  reg [ENTRY_W:0] live_n;
  reg past_rewind = 1'b0;
  wire [ENTRY_W:0] read_count = read_n - retire_n;
  reg [ENTRY_W:0] answered_count;
  reg [ENTRY_W:0] live_n_count;
  integer c;
  always @(*) begin
    answered_count = 0;
    for (c = 0; c < SLOTS; c = c + 1) begin
      live_n_count = retire_n + c[ENTRY_W:0];
      if (c[ENTRY_W:0] < live_count && e_answered[live_n_count[ENTRY_W-1:0]])
        answered_count = answered_count + 1'b1;
    end
  end
  always @(posedge clk) past_rewind <= !rst && dut.rewind;
  always @(posedge clk) begin
    if (past_valid && !rst) begin
      // rows freed once, by decided segments in allocation order
      assert ({1'b0, rxf_free_rows} == ROWS - used_rows);
      if (retire) begin
        assert (retire_n != alloc_n);
        assert (e_decided[retire_e]);
      end
      if (BEAT_CHECKS != 0) assert (kept_count <= SLOTS);

      // pointers of the unit against the records
      assert (wr_base == dut.wr_ptr_reg);
      assert (used_rows == dut.wr_ptr_reg - dut.release_row_reg);
      assert (dut.release_ptr_reg == retire_n[SLOT_W:0]);
      assert (dut.read_ptr_reg == read_n[SLOT_W:0]);
      assert (dut.alloc_ptr_reg == alloc_n[SLOT_W:0]);
      assert (read_count <= live_count);
      if (live_count != 0) assert (dut.release_row_reg == e_base[retire_e]);
      else assert (dut.release_row_reg == dut.wr_ptr_reg);
      if (read_n != alloc_n) assert (dut.read_row_reg == e_base[read_e]);
      else assert (dut.read_row_reg == dut.wr_ptr_reg);
      if (dut.issue_active_reg) begin
        assert (read_n != alloc_n && e_decided[read_e] && e_deliver[read_e]);
        assert (dut.issue_end_reg == e_base[read_e] + e_rows[read_e]);
      end

      // release behind read, delivered entries only once answered, rewind to the release
      assert (dut.answered_reg == answered_count);
      if (retire) begin
        assert (retire_n != read_n);
        if (e_deliver[retire_e]) assert (e_answered[retire_e]);
      end
      if (dut.rewind) assert (dut.answered_reg == 0);
      if (past_rewind) begin
        assert (dut.read_ptr_reg == dut.release_ptr_reg);
        assert (dut.read_row_reg == dut.release_row_reg);
      end

      for (k = 0; k < SLOTS; k = k + 1) begin
        live_n = retire_n + k[ENTRY_W:0];
        if (k[ENTRY_W:0] < live_count) begin
          if (k[ENTRY_W:0] < read_count) assert (e_decided[live_n[ENTRY_W-1:0]]);
          else assert (!e_answered[live_n[ENTRY_W-1:0]]);
          if (e_answered[live_n[ENTRY_W-1:0]]) assert (e_deliver[live_n[ENTRY_W-1:0]]);
          if (BEAT_CHECKS != 0) begin
            if (k[ENTRY_W:0] >= read_count) assert (!e_sent[live_n[ENTRY_W-1:0]]);
            if (e_answered[live_n[ENTRY_W-1:0]]) assert (e_sent[live_n[ENTRY_W-1:0]]);
          end
          assert (dut.slot_end_reg[live_n[SLOT_W-1:0]] ==
              e_base[live_n[ENTRY_W-1:0]] + e_rows[live_n[ENTRY_W-1:0]]);
          if (live_n + 1'b1 == alloc_n)
            assert (wr_base == e_base[live_n[ENTRY_W-1:0]] + e_rows[live_n[ENTRY_W-1:0]]);
          else
            assert (e_base[live_n[ENTRY_W-1:0] + 1'b1] ==
                e_base[live_n[ENTRY_W-1:0]] + e_rows[live_n[ENTRY_W-1:0]]);
          assert (dut.slot_decided_reg[live_n[SLOT_W-1:0]] == e_decided[live_n[ENTRY_W-1:0]]);
          if (e_decided[live_n[ENTRY_W-1:0]])
            assert (dut.slot_deliver_reg[live_n[SLOT_W-1:0]] == e_deliver[live_n[ENTRY_W-1:0]]);
        end
      end
      assert (live_count <= SLOTS);

      // committed payload in order, nothing dropped or repeated
      if (BEAT_CHECKS != 0 && rxf_c2h_valid) begin
        assert (exp_n != alloc_n);
        assert (e_decided[exp_e] && e_deliver[exp_e]);
        assert (rxf_c2h_session == {4'd0, e_session[exp_e]});
        assert (rxf_c2h_seq == 32'(e_seq[exp_e]));
        assert (rxf_c2h_len == exp_len);
        assert (rxf_c2h_last == exp_last);
        assert (rxf_c2h_keep == exp_keep);
        if (BYTE_CHECKS != 0 && track_in_beat) assert (beat_byte == e_track_byte[exp_e]);
      end
    end
  end

  // READ PIPELINE
  // Each row in the read pipeline is matched to the records, from the read issue through the RAM,
  // the row queue and the hold register to the output register. These invariants make the beat
  // checks inductive.
  wire [2:0] desc_count = dut.u_desc_queue.count_reg;
  wire [1:0] desc_head = dut.u_desc_queue.g_flops.rd_ptr_reg;
  wire [1:0] desc_tail = dut.u_desc_queue.wr_ptr_reg;
  wire [2:0] row_count = dut.u_row_queue.count_reg;
  wire [1:0] row_head = dut.u_row_queue.g_flops.rd_ptr_reg;
  wire [1:0] row_tail = dut.u_row_queue.wr_ptr_reg;
  wire issue_active = dut.issue_active_reg;
  wire inflight = dut.inflight_reg;
  wire out_valid = dut.out_valid_reg;
  wire out_last = dut.out_last_reg;
  wire hold_valid = dut.hold_valid_reg;
  wire seg_started = dut.seg_started_reg;

  reg [ENTRY_W:0] desc_entry[0:3];  // entry of each descriptor in the queue
  always @(posedge clk) begin
    if (dut.read_start && dut.desc_ready) desc_entry[desc_tail] <= read_n;
  end

  function automatic [ROW_W:0] first_row(input [ENTRY_W-1:0] e);
    first_row = (ROW_W + 1)'(e_trim[e] >> 5);
  endfunction

  function automatic [LEN_W-1:0] final_byte(input [ENTRY_W-1:0] e);
    final_byte = e_trim[e] + e_len[e] - 1'b1;
  endfunction

  function automatic [ROW_W:0] last_row(input [ENTRY_W-1:0] e);
    last_row = (ROW_W + 1)'(final_byte(e) >> 5);
  endfunction

  function automatic [ROW_W+1:0] last_half(input [ENTRY_W-1:0] e);
    last_half = (ROW_W + 2)'(final_byte(e) >> 4);
  endfunction

  function automatic [257:0] row_expect(input [ENTRY_W-1:0] e, input [ROW_W:0] row);
    reg [255:0] data;
    reg [LEN_W-1:0] last;
    begin
      data = 256'd0;
      last = final_byte(e);
      if (e_has_track[e] && (ROW_W + 1)'(e_track_index[e] >> 5) == row)
        data[{e_track_index[e][4:0], 3'b000}+:8] = e_track_byte[e];
      row_expect = {
        !(row == last_row(e) && !last[4]), !(row == first_row(e) && e_trim[e][4]), data
      };
    end
  endfunction

  // entries strictly between first and last are discarded
  function automatic discards_between(input [ENTRY_W:0] first, input [ENTRY_W:0] last);
    reg [ENTRY_W:0] n;
    integer m;
    begin
      discards_between = 1'b1;
      for (m = 1; m <= SLOTS; m = m + 1) begin
        n = first + m[ENTRY_W:0];
        if (n - retire_n < last - retire_n)
          if (!e_decided[n[ENTRY_W-1:0]] || e_deliver[n[ENTRY_W-1:0]]) discards_between = 1'b0;
      end
    end
  endfunction

  wire [ENTRY_W:0] head_n = desc_entry[desc_head];
  wire [ENTRY_W-1:0] head_e = head_n[ENTRY_W-1:0];
  wire [LEN_W-1:0] head_beats = out_valid ? (out_last ? 0 : LEN_W'(out_beat) + 1'b1) :
      LEN_W'(out_beat);
  wire [ROW_W+1:0] hold_half = (ROW_W + 2)'(e_trim[head_e] >> 4) + (ROW_W + 2)'(head_beats);
  wire [ROW_W+1:0] next_half = hold_half + hold_valid;
  wire next_in_head = desc_count != 0 && next_half <= last_half(head_e);
  wire [257:0] hold_row = row_expect(head_e, hold_half[ROW_W+1:1]);
  wire [127:0] hold_expect = hold_half[0] ? hold_row[255:128] : hold_row[127:0];
  wire lo_taken_expect = next_in_head && next_half[0] &&
      !(next_half[ROW_W+1:1] == first_row(head_e) && e_trim[head_e][4]);

  // Walk the rows of the queued segments from the next half to the read issue.
  reg [2:0] walk_desc;
  reg [ROW_W:0] walk_row;
  reg walk_rows_ok;
  reg walk_end_ok;
  reg [ENTRY_W:0] walk_n;
  reg [257:0] pipe_row;
  integer w;
  always @(*) begin
    walk_rows_ok = 1'b1;
    walk_desc = 3'd0;
    walk_n = head_n;
    walk_row = next_half[ROW_W+1:1];
    if (!next_in_head) begin
      walk_desc = desc_count == 0 ? 3'd0 : 3'd1;
      walk_n = desc_entry[desc_head+2'd1];
      walk_row = first_row(walk_n[ENTRY_W-1:0]);
    end
    for (w = 0; w < 5; w = w + 1) begin
      if (w[2:0] < row_count + inflight) begin
        if (w[2:0] < row_count) pipe_row = dut.u_row_queue.g_flops.mem_reg[row_head+w[1:0]];
        else pipe_row = {dut.inflight_hi_reg, dut.inflight_lo_reg, dut.u_ram.rd_data_reg};
        walk_n = desc_entry[desc_head+walk_desc[1:0]];
        if (walk_desc >= desc_count) walk_rows_ok = 1'b0;
        else if (pipe_row != row_expect(walk_n[ENTRY_W-1:0], walk_row)) walk_rows_ok = 1'b0;
        if (walk_desc < desc_count) begin
          if (walk_row == last_row(walk_n[ENTRY_W-1:0])) begin
            walk_desc = walk_desc + 1'b1;
            walk_n = desc_entry[desc_head+walk_desc[1:0]];
            walk_row = first_row(walk_n[ENTRY_W-1:0]);
          end else begin
            walk_row = walk_row + 1'b1;
          end
        end
      end
    end
    if (issue_active)
      walk_end_ok = walk_desc + 1'b1 == desc_count &&
          walk_row == dut.issue_row_reg - dut.read_row_reg;
    else walk_end_ok = walk_desc == desc_count;
  end

  reg [ENTRY_W:0] desc_n;
  reg [ENTRY_W:0] desc_next_n;
  reg [ENTRY_W:0] helper_n;
  reg [LEN_W:0] helper_span;
  reg [LEN_W-1:0] read_last;
  integer d;
  always @(posedge clk) begin
    if (HELPERS != 0 && past_valid && !rst) begin
      // queues
      assert (desc_count <= 4 && row_count + inflight <= 4);
      assert (dut.u_desc_queue.full_reg == (desc_count == 4));
      assert (dut.u_desc_queue.free_reg == 3'd4 - desc_count);
      assert (dut.u_desc_queue.g_flops.m_valid_reg == (desc_count != 0));
      assert (desc_tail == desc_head + desc_count[1:0]);
      assert (dut.u_row_queue.full_reg == (row_count == 4));
      assert (dut.u_row_queue.free_reg == 3'd4 - row_count);
      assert (dut.u_row_queue.g_flops.m_valid_reg == (row_count != 0));
      assert (row_tail == row_head + row_count[1:0]);

      // live entries against the slots and the RAM
      for (d = 0; d < SLOTS; d = d + 1) begin
        helper_n = retire_n + d[ENTRY_W:0];
        if (d[ENTRY_W:0] < live_count) begin
          assert (e_has_track[helper_n[ENTRY_W-1:0]] ==
              ((track_addr - e_base[helper_n[ENTRY_W-1:0]][ROW_W-1:0]) <
               ROW_W'(e_rows[helper_n[ENTRY_W-1:0]])));
          assert (e_track_index[helper_n[ENTRY_W-1:0]] == INDEX_W'({
              SEG_ROWS_W'(track_addr - e_base[helper_n[ENTRY_W-1:0]][ROW_W-1:0]), track_lane}));
          if (e_has_track[helper_n[ENTRY_W-1:0]])
            assert (track_value == e_track_byte[helper_n[ENTRY_W-1:0]]);
          if (helper_n - retire_n >= out_n - retire_n) assert (!e_sent[helper_n[ENTRY_W-1:0]]);
          if (dut.rewind_wait_reg && e_sent[helper_n[ENTRY_W-1:0]])
            assert (e_answered[helper_n[ENTRY_W-1:0]]);
          if (e_decided[helper_n[ENTRY_W-1:0]] && e_deliver[helper_n[ENTRY_W-1:0]]) begin
            helper_span = {1'b0, e_trim[helper_n[ENTRY_W-1:0]]} +
                {1'b0, e_len[helper_n[ENTRY_W-1:0]]};
            assert (e_len[helper_n[ENTRY_W-1:0]] != 0);
            assert (helper_span <= SEGMENT_LIMIT);
            assert (helper_span <= {e_rows[helper_n[ENTRY_W-1:0]], 5'd0});
            assert (dut.slot_trim_reg[helper_n[SLOT_W-1:0]] == e_trim[helper_n[ENTRY_W-1:0]]);
            assert (dut.slot_len_reg[helper_n[SLOT_W-1:0]] == e_len[helper_n[ENTRY_W-1:0]]);
            assert (dut.slot_seq_reg[helper_n[SLOT_W-1:0]] == 32'(e_seq[helper_n[ENTRY_W-1:0]]));
            assert (e_pub[helper_n[ENTRY_W-1:0]]);
          end
          if (e_pub[helper_n[ENTRY_W-1:0]])
            assert (dut.slot_session_reg[helper_n[SLOT_W-1:0]] ==
                6'(e_session[helper_n[ENTRY_W-1:0]]));
        end
      end

      // descriptors in entry order, read or being read, not yet sent
      for (d = 0; d < 4; d = d + 1) begin
        if (d[2:0] < desc_count) begin
          desc_n = desc_entry[desc_head+d[1:0]];
          assert (desc_n - retire_n < live_count);
          assert (e_decided[desc_n[ENTRY_W-1:0]] && e_deliver[desc_n[ENTRY_W-1:0]]);
          assert (!e_sent[desc_n[ENTRY_W-1:0]] && !e_answered[desc_n[ENTRY_W-1:0]]);
          assert (dut.u_desc_queue.g_flops.mem_reg[desc_head+d[1:0]] == {
              e_len[desc_n[ENTRY_W-1:0]], e_trim[desc_n[ENTRY_W-1:0]][3:0],
              6'(e_session[desc_n[ENTRY_W-1:0]]), 32'(e_seq[desc_n[ENTRY_W-1:0]])});
          if (d[2:0] + 1'b1 < desc_count) begin
            desc_next_n = desc_entry[desc_head+d[1:0]+2'd1];
            assert (desc_n - retire_n < desc_next_n - retire_n);
            assert (discards_between(desc_n, desc_next_n));
          end
        end
      end
      desc_n = desc_entry[desc_tail-2'd1];
      if (issue_active) begin
        assert (desc_count != 0 && desc_n == read_n);
      end else if (desc_count != 0) begin
        assert (desc_n - retire_n < read_n - retire_n);
        assert (discards_between(desc_n, read_n));
      end

      // read issue
      if (issue_active) begin
        read_last = final_byte(read_e);
        assert (!dut.rewind_wait_reg);
        assert (dut.issue_row_reg - dut.read_row_reg >= first_row(read_e));
        assert (dut.issue_row_reg - dut.read_row_reg <= last_row(read_e));
        assert (dut.issue_last_row_reg == dut.read_row_reg + last_row(read_e));
        assert (dut.issue_first_odd_reg == e_trim[read_e][4]);
        assert (dut.issue_last_odd_reg == read_last[4]);
        assert (dut.issue_first_row_reg ==
            (dut.issue_row_reg - dut.read_row_reg == first_row(read_e)));
      end
      if (dut.rewind_wait_reg)
        assert (desc_count == 0 && row_count == 0 && !inflight && !issue_active && !out_valid);

      // output position inside the live entries
      assert (out_n - retire_n <= live_count);
      assert (exp_n - retire_n <= live_count);
      if (out_n - retire_n > read_n - retire_n) assert (discards_between(read_n - 1'b1, out_n));

      // beat alignment and output register
      if (out_valid) begin
        assert (exp_n - retire_n < read_n - retire_n || exp_n == read_n && issue_active);
        assert (!e_sent[exp_e] && !e_answered[exp_e]);
      end
      if (out_valid && out_last) begin
        assert (!seg_started && !hold_valid);
        assert (exp_n - retire_n < read_n - retire_n);
        if (desc_count != 0) begin
          assert (exp_n - retire_n < head_n - retire_n);
          assert (discards_between(exp_n, head_n));
        end
      end else if (desc_count != 0) begin
        assert (head_n == exp_n);
        assert (seg_started == (head_beats != 0));
        assert ({head_beats, 4'd0} < {1'b0, e_len[head_e]});
        if (seg_started) assert (dut.rem_reg == e_len[head_e] - {head_beats, 4'd0});
      end else begin
        assert (!out_valid && out_beat == 0 && !seg_started);
      end
      // A bus reset empties the pipeline and leaves the read position until the rewind.
      if (desc_count == 0 && !dut.rewind_wait_reg) begin
        if (out_valid) assert (discards_between(exp_n, read_n));
        else assert (exp_n - retire_n >= read_n - retire_n);
      end
      if (hold_valid) begin
        assert (desc_count != 0 && hold_half <= last_half(head_e));
        assert (dut.hold_reg == hold_expect);
      end
      assert (dut.lo_taken_reg == lo_taken_expect);
      if (dut.lo_taken_reg) assert (row_count != 0);
      assert (walk_rows_ok);
      assert (walk_end_ok);
    end
  end

  // COVER
  reg [BEAT_W:0] prior_beats = 0;  // beats of the last segment taken whole
  reg [3:0] segments_out = 0;
  reg replay = 1'b0;  // a bus reset came in the middle of a segment
  always @(posedge clk) begin
    if (rst) begin
      prior_beats  <= 0;
      segments_out <= 0;
      replay       <= 1'b0;
    end else begin
      if (beat && rxf_c2h_last) begin
        prior_beats <= (BEAT_W + 1)'(out_beat) + 1'b1;
        if (segments_out != 4'hf) segments_out <= segments_out + 1'b1;
      end
      if (rst_bus && out_beat != 0) replay <= 1'b1;
    end
  end

  wire [ROW_W:0] exp_end = {1'b0, e_base[exp_e][ROW_W-1:0]} + (ROW_W + 1)'(e_rows[exp_e]);

  // The reduced size reaches four beats and the ring wrap within the cover depth.
  localparam integer SHORT_SEGMENTS = SEGMENT_MAX < 128;

  always @(posedge clk) begin
    if (past_valid && !rst) begin
      if (!SHORT_SEGMENTS) begin
        cover (beat && rxf_c2h_last && track_in_beat && out_beat == 2);
        cover (beat && rxf_c2h_last && alloc_n == 4 && e_trim[exp_e][3:0] == 4'd9);
      end else begin
        cover (beat && rxf_c2h_last && track_in_beat && out_beat == 3);
        cover (beat && out_beat == 0 && prior_beats >= 3 && exp_len > 32);
        cover (beat && rxf_c2h_last && exp_end > ROWS && segments_out >= 3);
        cover (beat && rxf_c2h_last && replay && e_trim[exp_e][4:0] == 5'd25);
        cover (dut.rewind && read_count == 2 && e_sent[read_e - 1'b1]);
      end
    end
  end

endmodule
