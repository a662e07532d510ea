module mst_rtx_buf_chk #(
    parameter integer SESSIONS = 64,
    parameter integer BLOCKS   = 2048,
    parameter integer BLOCK_W  = $clog2(BLOCKS)
) (
    input logic clk,
    input logic rst,
    input logic rst_bus,

    input logic                dma_seg_valid,
    input logic                dma_seg_ready,
    input logic [         5:0] dma_seg_session,
    input logic [        10:0] dma_seg_len,
    input logic                dma_dat_valid,
    input logic                dma_dat_ready,
    input logic [       127:0] dma_dat_data,
    input logic                dma_dat_last,
    input logic                bld_seg_req,
    input logic                rtb_seg_ack,
    input logic                rtb_seg_found,
    input logic [        10:0] rtb_seg_handle,
    input logic                bld_seg_start,
    input logic                bld_seg_cancel,
    input logic                bld_pay_start,
    input logic [        10:0] bld_pay_handle,
    input logic [        10:0] bld_pay_len,
    input logic                rtb_pay_valid,
    input logic                rtb_pay_last,
    input logic                rtb_rsv_ok,
    input logic                bld_txe_valid,
    input logic [         2:0] bld_txe_kind,
    input logic                eng_reset_stb,
    input logic [         5:0] eng_reset_session,
    input logic [SESSIONS-1:0] rtb_host_pending,
    input logic [SESSIONS-1:0] rtb_host_behind,

    // internal state of the design
    input logic [SESSIONS-1:0] pend_valid,
    input logic [SESSIONS-1:0] pend_loading,
    input logic [SESSIONS-1:0] flush_req,
    input logic               order_evt_reg,
    input logic               host_evt_reg,
    input logic               do_host,
    input logic               copy_seen_reg,
    input logic               order_good_reg,
    input logic [       31:0] order_seq_reg,
    input logic [$clog2(SESSIONS)-1:0] order_owner_reg,
    input logic               do_order,
    input logic               prep_pin_valid_reg,
    input logic [BLOCK_W-1:0] prep_pin_block_reg,
    input logic               send_pin_valid_reg,
    input logic [BLOCK_W-1:0] send_pin_block_reg,
    input logic               stream_valid_reg,
    input logic [BLOCK_W-1:0] stream_block_reg,
    input logic               chain_valid,
    input logic               chain_ready,
    input logic [BLOCK_W-1:0] chain_first,
    input logic               alloc_valid,
    input logic [BLOCK_W-1:0] alloc_block,
    input logic               copy_take,
    input logic               dma_take,
    input logic               copy_wr_req,
    input logic               copy_wr_grant,
    input logic [BLOCK_W+1:0] copy_wr_row,
    input logic               dma_wr_req,
    input logic               dma_wr_grant,
    input logic [BLOCK_W+1:0] dma_wr_row,
    input logic               free_push,
    input logic [BLOCK_W-1:0] free_push_block,
    input logic               copy_row_full,
    input logic               copy_emit,
    input logic               copy_pend_free
);

  // DMA HANDSHAKES
  // A DMA reset may take back a beat that waits
  dma_seg_held :
  assert property (@(posedge clk) disable iff ($sampled(rst || rst_bus))
    dma_seg_valid && !dma_seg_ready |=> dma_seg_valid && $stable(
      dma_seg_session
  ) && $stable(
      dma_seg_len
  ));
  dma_dat_held :
  assert property (@(posedge clk) disable iff ($sampled(rst || rst_bus))
    dma_dat_valid && !dma_dat_ready |=> dma_dat_valid && $stable(
      dma_dat_data
  ) && $stable(
      dma_dat_last
  ));
  quiet_in_reset :
  assert property (@(posedge clk)
    rst |-> !dma_seg_ready && !dma_dat_ready && !rtb_seg_ack && !rtb_pay_valid && !rtb_rsv_ok);
  dma_quiet_in_bus_reset :
  assert property (@(posedge clk) rst_bus |-> !dma_seg_ready && !dma_dat_ready);

  // SEGMENT LOOKUP: one answer within eight cycles, one request at a time
  lookup_answered :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_seg_req |-> ##[1:8] rtb_seg_ack);
  lookup_single :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_seg_req |=> !bld_seg_req until_with rtb_seg_ack);

  // PAYLOAD STREAM: words from edge k+4 on, no gap, last on the final word
  logic [8:0] words_left;
  logic [2:0] lead;
  always_ff @(posedge clk) begin
    if (rst) begin
      words_left <= '0;
      lead <= '0;
    end else if (bld_pay_start) begin
      words_left <= 9'((bld_pay_len + 11'd7) >> 3);
      lead <= 3'd3;
    end else if (lead != 0) begin
      lead <= lead - 3'd1;
    end else if (rtb_pay_valid) begin
      words_left <= words_left - 9'd1;
    end
  end
  stream_no_overlap :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_pay_start |-> words_left == 0 || (lead == 0 && words_left == 1));
  stream_on_time :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    !bld_pay_start |-> rtb_pay_valid == (lead == 0 && words_left != 0));
  stream_last :
  assert property (@(posedge clk) disable iff ($sampled(rst)) rtb_pay_valid |-> rtb_pay_last == (words_left == 1));

  // BLOCK OWNERSHIP
  // Every block is free or owned; a take needs a free block, a return an owned one.
  logic [BLOCKS-1:0] owned;
  wire take = alloc_valid && (copy_take || dma_take);
  wire give = chain_valid && chain_ready;
  always_ff @(posedge clk) begin
    if (rst) begin
      owned <= '0;
    end else begin
      if (take) owned[alloc_block] <= 1'b1;
      if (free_push) owned[free_push_block] <= 1'b0;
    end
  end

  take_free_block :
  assert property (@(posedge clk) disable iff ($sampled(rst)) take |-> !owned[alloc_block]);
  return_owned_block :
  assert property (@(posedge clk) disable iff ($sampled(rst)) free_push |-> owned[free_push_block]);
  prep_pinned_not_returned :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    give && prep_pin_valid_reg |-> chain_first != prep_pin_block_reg);
  send_pinned_not_returned :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    give && send_pin_valid_reg |-> chain_first != send_pin_block_reg);
  streamed_not_returned :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    give && stream_valid_reg |-> chain_first != stream_block_reg);
  stream_owned_block :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_pay_start |-> owned[bld_pay_handle[BLOCK_W-1:0]]);
  write_owned_block :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    (copy_wr_grant |-> owned[copy_wr_row[BLOCK_W+1:2]])
    and (dma_wr_grant |-> owned[dma_wr_row[BLOCK_W+1:2]]));
  // an order event waits for its copy and is taken before the next copied order frame ends
  order_event_taken :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    bld_txe_valid && bld_txe_kind == 3'd0 && copy_seen_reg |-> !order_evt_reg || do_order);
  // An event without a copy (a frame aborted on its first word) never replaces or drops the
  // one that waits, or the copy of the earlier frame would take the later SEQ.
  // the session and SEQ of a waiting host event are loaded by every host event
  host_event_taken :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    bld_txe_valid && bld_txe_kind == 3'd1 |-> !host_evt_reg || do_host);
  order_event_kept :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    order_evt_reg && !do_order |=> order_evt_reg && $stable(order_seq_reg)
        && $stable(order_good_reg) && $stable(order_owner_reg));

  // PINS SEEN AT THE PORTS
  // A segment handed out by a lookup is held by its prepared frame until that frame starts or
  // is cancelled, then by the running frame until its transmit event.
  logic               held_prep_valid;
  logic [BLOCK_W-1:0] held_prep_block;
  logic               held_send_valid;
  logic [BLOCK_W-1:0] held_send_block;
  wire segment_event = bld_txe_valid && (bld_txe_kind == 3'd1 || bld_txe_kind == 3'd2);
  always_ff @(posedge clk) begin
    if (rst) begin
      held_prep_valid <= 1'b0;
      held_send_valid <= 1'b0;
    end else begin
      if (rtb_seg_ack && rtb_seg_found) begin
        held_prep_valid <= 1'b1;
        held_prep_block <= rtb_seg_handle[BLOCK_W-1:0];
      end else if (bld_seg_start || bld_seg_cancel) begin
        held_prep_valid <= 1'b0;
      end
      if (bld_seg_start) begin
        held_send_valid <= held_prep_valid;
        held_send_block <= held_prep_block;
      end else if (segment_event) begin
        held_send_valid <= 1'b0;
      end
    end
  end

  prepared_segment_kept :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    give && held_prep_valid |-> chain_first != held_prep_block);
  sent_segment_kept :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    give && held_send_valid |-> chain_first != held_send_block);
  stream_of_sent_segment :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    bld_pay_start |-> held_send_valid && bld_pay_handle[BLOCK_W-1:0] == held_send_block);
  handover_of_prepared :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    (bld_seg_start || bld_seg_cancel) |-> held_prep_valid);

  // SESSION RESET
  host_pending_drops :
  assert property (@(posedge clk) disable iff ($sampled(rst)) eng_reset_stb |=> !rtb_host_pending[$past(
      eng_reset_session
  )]);
  host_behind_drops :
  assert property (@(posedge clk) disable iff ($sampled(rst)) eng_reset_stb |=> !rtb_host_behind[$past(
      eng_reset_session
  )]);

  // PENDING LISTS
  host_behind_needs_list :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (rtb_host_behind & ~pend_valid) == '0);
  // A new head is loaded behind the one just sent, so the throttle must see it waiting.
  host_behind_while_loading :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      (pend_loading & ~flush_req & ~rtb_host_behind) == '0);

  copy_row_kept :
  assert property (@(posedge clk) disable iff ($sampled(rst)) copy_row_full && copy_emit |-> copy_pend_free);
  one_write_a_bank :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    copy_wr_grant && dma_wr_grant |-> copy_wr_row[0] != dma_wr_row[0]);

endmodule

bind mst_rtx_buf mst_rtx_buf_chk #(
    .SESSIONS(SESSIONS),
    .BLOCKS  (BLOCKS),
    .BLOCK_W (BLOCK_W)
) u_chk (
    .*,
    .order_evt_reg     (u_events.order_evt_reg),
    .host_evt_reg      (u_events.host_evt_reg),
    .copy_seen_reg     (u_events.copy_seen_reg),
    .order_good_reg    (u_events.order_good_reg),
    .order_seq_reg     (u_events.order_seq_reg),
    .order_owner_reg   (u_events.order_owner_reg),
    .prep_pin_valid_reg(u_lookup.prep_pin_valid_reg),
    .prep_pin_block_reg(u_lookup.prep_pin_block_reg),
    .send_pin_valid_reg(u_lookup.send_pin_valid_reg),
    .send_pin_block_reg(u_lookup.send_pin_block_reg),
    .stream_valid_reg  (u_lookup.stream_valid_reg),
    .stream_block_reg  (u_lookup.stream_block_reg),
    .free_push      (u_free.push),
    .free_push_block(u_free.push_block),
    .copy_row_full  (u_copy.row_full_reg),
    .copy_emit      (u_copy.emit),
    .copy_pend_free (u_copy.pend_free)
);

// Order copies: every block that a copy takes is accounted in the result of its frame.
module mst_rtx_copy_chk #(
    parameter integer COUNT_W = 12
) (
    input logic               clk,
    input logic               rst,
    input logic               copy_active,
    input logic               copy_ending,
    input logic               copy_abort_wait,
    input logic               copy_row_full,
    input logic               copy_pend_valid,
    input logic               copy_emit,
    input logic               copy_result_push,
    input logic               copy_head_free,
    input logic               copy_next_valid,
    input logic               done_valid,
    input logic               done_aborted,
    input logic [        8:0] done_len,
    input logic [        1:0] done_count,
    input logic [COUNT_W-1:0] copy_held
);

  // An idle copy with no result waiting holds no block under a credit.
  copy_blocks_accounted :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    !copy_active && !copy_ending && !copy_abort_wait && !copy_row_full && !copy_pend_valid
        && !done_valid |-> copy_held == '0);
  copy_good_count :
  assert property (@(posedge clk) disable iff ($sampled(rst))
    done_valid && !done_aborted |-> done_count == ((done_len > 9'd128) ? 2'd2 : 2'd1));
  // The rows of an ended frame are written before the next frame's first payload word.
  copy_tail_drained :
  assert property (@(posedge clk) disable iff ($sampled(rst)) copy_ending && copy_active |-> !copy_emit);
  copy_result_room :
  assert property (@(posedge clk) disable iff ($sampled(rst)) copy_result_push |-> copy_head_free || !copy_next_valid);

endmodule

bind mst_rtx_buf mst_rtx_copy_chk #(
    .COUNT_W(COUNT_W)
) u_copy_chk (
    .clk             (clk),
    .rst             (rst),
    .copy_active     (u_copy.active_reg),
    .copy_ending     (u_copy.ending_reg),
    .copy_abort_wait (u_copy.abort_wait_reg),
    .copy_row_full   (u_copy.row_full_reg),
    .copy_pend_valid (u_copy.pend_valid_reg),
    .copy_emit       (u_copy.emit),
    .copy_result_push(u_copy.result_push),
    .copy_head_free  (u_copy.head_free),
    .copy_next_valid (u_copy.next_valid_reg),
    .done_valid      (copy_done),
    .done_aborted    (copy_done_aborted),
    .done_len        (copy_done_len),
    .done_count      (copy_done_count),
    .copy_held       (u_free.copy_held_reg)
);
