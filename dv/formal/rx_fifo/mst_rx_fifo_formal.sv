// Formal harness of mst_rx_fifo with 128 rows, two slots and one tracked payload byte.
module mst_rx_fifo_formal #(
    parameter integer ROWS = 128,
    parameter integer SLOTS = 2,
    parameter integer SEGMENT_MAX = 2047,
    parameter integer BEAT_CHECKS = 1,  // C2H beats against the records
    parameter integer BYTE_CHECKS = 1   // the kept byte in its beat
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
  localparam integer ENTRIES = 8;  // allocations the harness remembers
  localparam integer ENTRY_W = 3;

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
  reg [6:0] e_rows[0:ENTRIES-1];
  reg [ENTRIES-1:0] e_pub = 0;
  reg [ENTRIES-1:0] e_decided = 0;
  reg [ENTRIES-1:0] e_deliver = 0;
  reg [ENTRIES-1:0] e_sent = 0;  // every beat taken since the last bus reset
  reg [ENTRIES-1:0] e_answered = 0;
  reg [LEN_W-1:0] e_trim[0:ENTRIES-1];
  reg [LEN_W-1:0] e_len[0:ENTRIES-1];
  reg [3:0] e_seq[0:ENTRIES-1];
  reg [1:0] e_session[0:ENTRIES-1];
  reg [ENTRIES-1:0] e_has_track = 0;
  reg [11:0] e_track_index[0:ENTRIES-1];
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
    if (prs_rxf_wr_valid) assume ({3'd0, prs_rxf_wr_offset} < rxf_free_rows);
    if (prs_rxf_alloc_valid) assume (rxf_slot_free && {3'd0, prs_rxf_alloc_rows} <= rxf_free_rows);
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
      // A segment payload is at most 1,460 bytes, and the unit sums trim and length in 11 bits.
      if (eng_rxc_commit && eng_rxc_len != 0) begin
        assume ({1'b0, eng_rxc_trim_front} + {1'b0, eng_rxc_len} <= {e_rows[dec_e], 5'd0});
        assume ({1'b0, eng_rxc_trim_front} + {1'b0, eng_rxc_len} <= 1460);
      end
    end
    assume (eng_rxc_seq[31:4] == 0);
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
  reg [7:0] out_beat = 0;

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
        e_track_index[alloc_n[ENTRY_W-1:0]] <= {track_rel[6:0], track_lane};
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
        e_seq[dec_e]     <= eng_rxc_seq[3:0];
      end
      if (dma_rxf_release) e_answered[answer_e] <= 1'b1;
      if (retire) retire_n <= retire_n + 1'b1;
      if (dut.rewind) read_n <= retire_n + retire;
      else if (read_step) read_n <= read_n + 1'b1;
      used_rows <= used_rows + (prs_rxf_alloc_valid ? prs_rxf_alloc_rows : 0) -
          (retire ? e_rows[retire_e] : 0);
      if (rst_bus) begin
        e_sent   <= e_sent & e_answered;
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
  wire [11:0] track_offset = e_track_index[exp_e] - {1'b0, e_trim[exp_e]};
  wire track_in_beat = e_has_track[exp_e] && e_track_index[exp_e] >= {1'b0, e_trim[exp_e]} &&
      e_track_index[exp_e] < {1'b0, e_trim[exp_e]} + {1'b0, exp_len} &&
      track_offset[11:4] == out_beat;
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
      if (BEAT_CHECKS != 0) assert (kept_count <= 7);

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
        assert (rxf_c2h_seq == {28'd0, e_seq[exp_e]});
        assert (rxf_c2h_len == exp_len);
        assert (rxf_c2h_last == exp_last);
        assert (rxf_c2h_keep == exp_keep);
        if (BYTE_CHECKS != 0 && track_in_beat) assert (beat_byte == e_track_byte[exp_e]);
      end
    end
  end

  // COVER
  always @(posedge clk) begin
    if (past_valid && !rst) begin
      cover (beat && rxf_c2h_last && track_in_beat && out_beat == 2);
      cover (beat && rxf_c2h_last && alloc_n == 4 && e_trim[exp_e][3:0] == 4'd9);
    end
  end

endmodule
