module mst_rx_fifo_chk #(
    parameter integer ROWS        = 512,
    parameter integer SLOTS       = 32,
    parameter integer SEGMENT_MAX = 2047
) (
    input wire                                     clk,
    input wire                                     rst,
    input wire                                     rst_bus,
    input wire                                     prs_rxf_wr_valid,
    input wire [$clog2((SEGMENT_MAX+31)/32+1)-1:0] prs_rxf_wr_offset,
    input wire [                   $clog2(ROWS):0] rxf_free_rows,
    input wire                                     prs_rxf_alloc_valid,
    input wire                                     rxf_slot_free,
    input wire                                     prs_rxf_pub_valid,
    input wire [                $clog2(SLOTS)-1:0] prs_rxf_pub_slot,
    input wire                                     eng_rxc_valid,
    input wire [                  $clog2(SLOTS):0] eng_rxc_handle,
    input wire                                     rxf_c2h_valid,
    input wire                                     rxf_c2h_ready,
    input wire [                            127:0] rxf_c2h_data,
    input wire [                             15:0] rxf_c2h_keep,
    input wire                                     rxf_c2h_last,
    input wire [                              5:0] rxf_c2h_session,
    input wire [        $clog2(SEGMENT_MAX+1)-1:0] rxf_c2h_len,
    input wire [                             31:0] rxf_c2h_seq,
    input wire                                     dma_rxf_release,
    input wire [                   $clog2(ROWS):0] wr_ptr_reg,
    input wire [                   $clog2(ROWS):0] read_row_reg,
    input wire [                   $clog2(ROWS):0] release_row_reg,
    input wire [                  $clog2(SLOTS):0] alloc_ptr_reg,
    input wire [                  $clog2(SLOTS):0] read_ptr_reg,
    input wire [                  $clog2(SLOTS):0] release_ptr_reg,
    input wire [                  $clog2(SLOTS):0] release_ptr_next,
    input wire [                  $clog2(SLOTS):0] answered_reg,
    input wire [                        SLOTS-1:0] slot_decided_reg,
    input wire                                     release_entry,
    input wire                                     rewind,
    input wire                                     rewind_wait_reg,
    input wire                                     read_pass,
    input wire                                     issue_active_reg,
    input wire                                     inflight_reg,
    input wire                                     row_queue_ready,
    input wire                                     read_start,
    input wire                                     desc_ready,
    input wire [$clog2((SEGMENT_MAX+31)/32+1)-1:0] prs_rxf_alloc_rows,
    input wire [                            255:0] prs_rxf_wr_data,
    input wire                                     prs_rxf_pub_keep,
    input wire [                              5:0] prs_rxf_pub_session,
    input wire                                     eng_rxc_commit,
    input wire [        $clog2(SEGMENT_MAX+1)-1:0] eng_rxc_trim_front,
    input wire [        $clog2(SEGMENT_MAX+1)-1:0] eng_rxc_len,
    input wire [                             31:0] eng_rxc_seq,
    input wire [                   $clog2(ROWS):0] issue_row_reg,
    input wire [                   $clog2(ROWS):0] issue_last_row_reg,
    input wire                                     issue_first_odd_reg,
    input wire                                     issue_last_odd_reg,
    input wire                                     issue_first_row_reg,
    input wire [                   $clog2(ROWS):0] first_row_offset,
    input wire [                   $clog2(ROWS):0] last_row_offset,
    input wire [        $clog2(SEGMENT_MAX+1)-1:0] read_trim,
    input wire [        $clog2(SEGMENT_MAX+1)-1:0] read_final,
    input wire [                              2:0] desc_count,
    input wire [                              2:0] row_queue_count,
    input wire                                     desc_valid,
    input wire [        $clog2(SEGMENT_MAX+1)-1:0] desc_len,
    input wire [                              3:0] desc_shift,
    input wire [                              5:0] desc_session,
    input wire [                             31:0] desc_seq,
    input wire                                     lo_taken_reg,
    input wire                                     hold_valid_reg,
    input wire                                     seg_started_reg,
    input wire [        $clog2(SEGMENT_MAX+1)-1:0] rem_reg,
    input wire                                     out_valid_reg,
    input wire                                     out_last_reg
);

  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer LEN_W = $clog2(SEGMENT_MAX + 1);
  localparam integer SEG_ROWS_W = $clog2((SEGMENT_MAX + 31) / 32 + 1);

  wire [ ROW_W:0] rows_used = wr_ptr_reg - release_row_reg;
  wire [ ROW_W:0] rows_read = read_row_reg - release_row_reg;
  wire [SLOT_W:0] slots_used = alloc_ptr_reg - release_ptr_reg;
  wire [SLOT_W:0] slots_read = read_ptr_reg - release_ptr_reg;
  wire            bus_reset = rst || rst_bus;

  function automatic bit slot_live(input [SLOT_W:0] head, input [SLOT_W:0] alloc,
                                   input [SLOT_W-1:0] slot);
    reg [SLOT_W:0] distance;
    reg [SLOT_W:0] used;
    begin
      distance = {1'b0, slot} - {1'b0, head[SLOT_W-1:0]};
      distance = {1'b0, distance[SLOT_W-1:0]};
      used = alloc - head;
      slot_live = distance < used;
    end
  endfunction

  // PARAMETERS
  initial begin
    assert ((1 << ROW_W) == ROWS && (1 << SLOT_W) == SLOTS && SEGMENT_MAX >= 32 &&
            ROW_W > SEG_ROWS_W)
    else $error("RX FIFO sizes out of range: %0d rows, %0d slots", ROWS, SLOTS);
  end

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) rst |=> !rxf_c2h_valid);
  a_idle_after_bus_reset :
  assert property (@(posedge clk) rst_bus |=> !rxf_c2h_valid);
  a_no_beat_in_bus_reset :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rst_bus |-> !(rxf_c2h_valid && rxf_c2h_ready));

  // OCCUPANCY
  a_rows_bounded :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rows_used <= ROWS);
  a_slots_bounded :
  assert property (@(posedge clk) disable iff ($sampled(rst)) slots_used <= SLOTS);
  a_free_rows :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rxf_free_rows == ROWS - rows_used);

  // POSITIONS
  // The release position never passes the read position, which never passes the write position.
  a_release_behind_read_slots :
  assert property (@(posedge clk) disable iff ($sampled(rst)) slots_read <= slots_used);
  a_release_behind_read_rows :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rows_read <= rows_used);
  a_release_held_only :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      release_ptr_next != release_ptr_reg |-> slots_read != 0);
  a_answered_bounded :
  assert property (@(posedge clk) disable iff ($sampled(rst)) answered_reg <= slots_read);
  a_rewind_to_release :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      rewind |=> read_ptr_reg == release_ptr_reg && read_row_reg == release_row_reg);
  a_rewind_after_answers :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rewind |-> answered_reg == 0);
  a_rewind_follows_bus_reset :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      $fell(rst_bus) |-> ##[0:SLOTS] (rewind || $past(rewind)));
  // An entry read while the rewind waits would be read again after it.
  a_no_read_in_rewind_wait :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      (rst_bus || rewind_wait_reg) |-> !read_start && !read_pass);
  a_no_issue_in_rewind_wait :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      rewind_wait_reg |-> !issue_active_reg);

  // PARSER SIDE
  a_write_in_free_space :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) prs_rxf_wr_valid |-> {1'b0, prs_rxf_wr_offset} < rxf_free_rows);
  a_alloc_with_slot :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) prs_rxf_alloc_valid |-> rxf_slot_free);
  a_publish_live_slot :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) prs_rxf_pub_valid |-> slot_live(
      release_ptr_reg, alloc_ptr_reg, prs_rxf_pub_slot
  ) && !slot_decided_reg[prs_rxf_pub_slot])
  else
    $error(
        "publish of slot %0d, release %0d alloc %0d decided %b",
        prs_rxf_pub_slot,
        release_ptr_reg,
        alloc_ptr_reg,
        slot_decided_reg
    );

  // ENGINE SIDE
  a_decide_live_slot :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) eng_rxc_valid && !eng_rxc_handle[SLOT_W] |-> slot_live(
      release_ptr_reg, alloc_ptr_reg, eng_rxc_handle[SLOT_W-1:0]
  ) && !slot_decided_reg[eng_rxc_handle[SLOT_W-1:0]]);

  // INTERNAL QUEUES NEVER REFUSE
  a_row_queue :
  assert property (@(posedge clk) disable iff ($sampled(bus_reset)) inflight_reg |-> row_queue_ready);
  a_desc_queue :
  assert property (@(posedge clk) disable iff ($sampled(bus_reset)) read_start |-> desc_ready);

  // C2H HANDSHAKE
  a_c2h_held :
  assert property (@(posedge clk) disable iff ($sampled(
      bus_reset
  )) rxf_c2h_valid && !rxf_c2h_ready |=> rxf_c2h_valid && $stable(
      {rxf_c2h_data, rxf_c2h_keep, rxf_c2h_last, rxf_c2h_session, rxf_c2h_len, rxf_c2h_seq}
  ));
  a_c2h_keep_shape :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) rxf_c2h_valid |-> rxf_c2h_keep[0] && ((rxf_c2h_keep & (rxf_c2h_keep + 16'd1)) == 16'd0) &&
      (rxf_c2h_last || rxf_c2h_keep == 16'hffff));

  // ALLOCATION RECORDS
  // Every allocation is kept from its alloc to its release, so delivery is checked in
  // allocation order against what the engine decided. One RAM byte is followed into the output.
  localparam integer ENTRIES = 2 * SLOTS;
  localparam integer ENTRY_W = $clog2(ENTRIES);
  localparam integer TRACK_ROW = ROWS - 3;
  localparam integer TRACK_LANE = 21;

  logic [  ENTRY_W:0] alloc_n;
  logic [  ENTRY_W:0] retire_n;
  logic [  ENTRY_W:0] out_n;
  logic [    ROW_W:0] wr_base;
  logic [    ROW_W:0] used_rows;
  logic [        7:0] out_beat;
  logic [        7:0] track_value;
  logic               track_known = 1'b0;  // RAM contents survive reset, so this is never cleared

  logic [SEG_ROWS_W-1:0] e_rows[ENTRIES];
  logic [ENTRIES-1:0] e_live;
  logic [ENTRIES-1:0] e_pub;
  logic [ENTRIES-1:0] e_decided;
  logic [ENTRIES-1:0] e_deliver;
  logic [ENTRIES-1:0] e_sent;  // every beat taken since the last bus reset
  logic [ENTRIES-1:0] e_answered;
  logic [  LEN_W-1:0] e_trim[ENTRIES];
  logic [  LEN_W-1:0] e_len[ENTRIES];
  logic [       31:0] e_seq[ENTRIES];
  logic [        5:0] e_session[ENTRIES];
  logic               e_has_track[ENTRIES];
  logic [       11:0] e_track_index[ENTRIES];
  logic [        7:0] e_track_byte[ENTRIES];

  function automatic [ENTRY_W:0] latest(input [ENTRY_W:0] next, input [SLOT_W-1:0] slot);
    logic [ENTRY_W:0] back;
    back   = (next - 1'b1 - slot) & (SLOTS - 1);
    latest = next - 1'b1 - back;
  endfunction

  wire [ENTRY_W-1:0] pub_e = latest(alloc_n, prs_rxf_pub_slot[SLOT_W-1:0]);
  wire [ENTRY_W-1:0] dec_e = latest(alloc_n, eng_rxc_handle[SLOT_W-1:0]);
  wire [ENTRY_W-1:0] alloc_e = alloc_n[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] retire_e = retire_n[ENTRY_W-1:0];
  wire decide = eng_rxc_valid && !eng_rxc_handle[SLOT_W];
  wire retire = release_ptr_next != release_ptr_reg;
  wire c2h_beat = rxf_c2h_valid && rxf_c2h_ready;
  wire [ENTRY_W:0] live_count = alloc_n - retire_n;

  // Discarded allocations ahead of the output are passed over, as the reader does.
  logic [ENTRY_W:0] exp_n;
  always_comb begin
    exp_n = out_n;
    for (int k = 0; k < ENTRIES; k++) begin
      if (exp_n != alloc_n && e_decided[exp_n[ENTRY_W-1:0]] && !e_deliver[exp_n[ENTRY_W-1:0]])
        exp_n = exp_n + 1'b1;
    end
  end
  wire [ENTRY_W-1:0] exp_e = exp_n[ENTRY_W-1:0];

  // The DMA answers the oldest delivered entry that has been taken whole and not yet answered.
  logic [ENTRY_W:0] answer_n;
  logic             answer_known;
  always_comb begin
    answer_n = retire_n;
    answer_known = 1'b0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (!answer_known && answer_n != alloc_n) begin
        if (e_deliver[answer_n[ENTRY_W-1:0]] && !e_answered[answer_n[ENTRY_W-1:0]])
          answer_known = 1'b1;
        else answer_n = answer_n + 1'b1;
      end
    end
  end
  wire [ENTRY_W-1:0] answer_e = answer_n[ENTRY_W-1:0];

  wire [ROW_W-1:0] wr_row = wr_base[ROW_W-1:0] + prs_rxf_wr_offset;
  wire track_write = prs_rxf_wr_valid && wr_row == TRACK_ROW;
  wire [7:0] write_byte = prs_rxf_wr_data[TRACK_LANE*8+:8];
  wire [ROW_W-1:0] track_rel = ROW_W'(TRACK_ROW) - wr_base[ROW_W-1:0];

  always_ff @(posedge clk) begin
    if (track_write) begin
      track_value <= write_byte;
      track_known <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      alloc_n   <= '0;
      retire_n  <= '0;
      out_n     <= '0;
      wr_base   <= '0;
      used_rows <= '0;
      out_beat  <= '0;
      e_live    <= '0;
    end else begin
      if (prs_rxf_alloc_valid) begin
        e_rows[alloc_e]        <= prs_rxf_alloc_rows;
        e_live[alloc_e]        <= 1'b1;
        e_pub[alloc_e]         <= 1'b0;
        e_decided[alloc_e]     <= 1'b0;
        e_deliver[alloc_e]     <= 1'b0;
        e_sent[alloc_e]        <= 1'b0;
        e_answered[alloc_e]    <= 1'b0;
        e_has_track[alloc_e]   <= track_rel < prs_rxf_alloc_rows && (track_known || track_write);
        e_track_index[alloc_e] <= {7'(track_rel), 5'(TRACK_LANE)};
        e_track_byte[alloc_e]  <= track_write ? write_byte : track_value;
        alloc_n                <= alloc_n + 1'b1;
        wr_base                <= wr_base + prs_rxf_alloc_rows;
      end
      if (prs_rxf_pub_valid) begin
        e_session[pub_e] <= prs_rxf_pub_session;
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
        e_seq[dec_e]     <= eng_rxc_seq;
      end
      if (dma_rxf_release && answer_known) e_answered[answer_e] <= 1'b1;
      if (retire) begin
        retire_n         <= retire_n + 1'b1;
        e_live[retire_e] <= 1'b0;
      end
      used_rows <= used_rows + (prs_rxf_alloc_valid ? prs_rxf_alloc_rows : 0) -
          (retire ? e_rows[retire_e] : 0);

      // A bus reset forgets every entry that is not answered, and the rewind has them read again.
      if (rst_bus) begin
        e_sent   <= '0;
        out_beat <= '0;
      end else if (c2h_beat && rxf_c2h_last) begin
        e_sent[exp_e] <= 1'b1;
        out_beat      <= '0;
      end else if (c2h_beat) begin
        out_beat <= out_beat + 1'b1;
      end
      if (rewind) out_n <= retire_n + retire;
      else if (c2h_beat && rxf_c2h_last) out_n <= exp_n + 1'b1;
      else out_n <= exp_n;
    end
  end

  // EXPECTED BEAT
  wire [LEN_W-1:0] exp_len = e_len[exp_e];
  wire [LEN_W-1:0] exp_last_beat = (exp_len - 1'b1) >> 4;
  wire exp_last = exp_last_beat == LEN_W'(out_beat);
  wire [LEN_W-1:0] exp_rem = exp_len - LEN_W'({out_beat, 4'd0});
  wire [15:0] exp_keep = exp_last ? ~(16'hffff << exp_rem[4:0]) : 16'hffff;
  wire [11:0] track_offset = e_track_index[exp_e] - 12'(e_trim[exp_e]);
  wire track_in_beat = e_has_track[exp_e] && e_track_index[exp_e] >= 12'(e_trim[exp_e]) &&
      e_track_index[exp_e] < 12'(e_trim[exp_e]) + 12'(exp_len) && track_offset[11:4] == out_beat;

  // ROWS AND SLOTS RELEASED ONCE
  a_rows_accounted :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rxf_free_rows == ROWS - used_rows);
  a_retire_decided :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      retire |-> retire_n != alloc_n && e_decided[retire_e]);
  a_release_once :
  assert property (@(posedge clk) disable iff ($sampled(rst)) retire |-> e_live[retire_e]);
  a_slots_live :
  assert property (@(posedge clk) disable iff ($sampled(rst)) live_count <= SLOTS);

  // DELIVERED ENTRIES HELD UNTIL ANSWERED
  a_answer_after_send :
  assert property (@(posedge clk) disable iff ($sampled(bus_reset))
      dma_rxf_release |-> answer_known && e_sent[answer_e]);
  a_release_answered :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      retire && e_deliver[retire_e] |-> e_answered[retire_e]);
  a_release_entry_delivered :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      release_entry |-> e_deliver[retire_e]);

  // COMMITTED PAYLOAD IN ORDER
  a_beat_expected :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      rxf_c2h_valid |-> exp_n != alloc_n && e_decided[exp_e] && e_deliver[exp_e] &&
      !e_answered[exp_e]);
  a_beat_fields :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      rxf_c2h_valid |-> rxf_c2h_session == e_session[exp_e] && rxf_c2h_seq == e_seq[exp_e] &&
      rxf_c2h_len == exp_len && rxf_c2h_last == exp_last && rxf_c2h_keep == exp_keep);
  a_tracked_byte :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      rxf_c2h_valid && track_in_beat |-> rxf_c2h_data[track_offset[3:0]*8+:8] == e_track_byte[exp_e]);

  // READ PIPELINE
  // The control part of the invariants that close the formal proof by induction.
  wire [ROW_W:0] issue_offset = issue_row_reg - read_row_reg;
  wire [LEN_W+3:0] beats_done = {(LEN_W)'(out_beat) + (LEN_W)'(out_valid_reg), 4'd0};

  a_issue_in_segment :
  assert property (@(posedge clk) disable iff ($sampled(rst)) issue_active_reg |->
      issue_offset >= first_row_offset && issue_offset <= last_row_offset &&
      issue_last_row_reg == read_row_reg + last_row_offset &&
      issue_first_odd_reg == read_trim[4] && issue_last_odd_reg == read_final[4] &&
      issue_first_row_reg == (issue_offset == first_row_offset));
  a_issue_described :
  assert property (@(posedge clk) disable iff ($sampled(rst)) issue_active_reg |-> desc_count != 0);
  a_row_queue_room :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      {1'b0, row_queue_count} + {3'd0, inflight_reg} <= 4'd4);
  a_empty_until_rewind :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rewind_wait_reg |->
      desc_count == 0 && row_queue_count == 0 && !inflight_reg && !issue_active_reg &&
      !out_valid_reg);
  a_last_beat_alone :
  assert property (@(posedge clk) disable iff ($sampled(rst)) out_valid_reg && out_last_reg |->
      !seg_started_reg && !hold_valid_reg);
  a_hold_described :
  assert property (@(posedge clk) disable iff ($sampled(rst)) hold_valid_reg |-> desc_valid);
  a_lo_taken_queued :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      lo_taken_reg |-> row_queue_count != 0);
  a_mid_segment :
  assert property (@(posedge clk) disable iff ($sampled(rst)) out_valid_reg && !out_last_reg |->
      desc_valid && seg_started_reg);
  a_desc_head_expected :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      desc_valid && !(out_valid_reg && out_last_reg) |-> exp_n != alloc_n &&
      desc_len == e_len[exp_e] && desc_shift == e_trim[exp_e][3:0] &&
      desc_session == e_session[exp_e] && desc_seq == e_seq[exp_e]);
  a_remaining_bytes :
  assert property (@(posedge clk) disable iff ($sampled(rst)) seg_started_reg |->
      beats_done < (LEN_W + 4)'(desc_len) &&
      (LEN_W + 4)'(rem_reg) == (LEN_W + 4)'(desc_len) - beats_done);

  // COVER
  c_rewind_behind_read :
  cover property (@(posedge clk) disable iff ($sampled(rst)) rewind && slots_read > 2);
  c_release_passes_discard :
  cover property (@(posedge clk) disable iff ($sampled(rst)) retire && !e_deliver[retire_e] && slots_read > 1);

endmodule

bind mst_rx_fifo mst_rx_fifo_chk #(
    .ROWS       (ROWS),
    .SLOTS      (SLOTS),
    .SEGMENT_MAX(SEGMENT_MAX)
) u_chk (.*);
