// Shared retransmit store: blocks, per-session segment lists and payload streams.
module mst_rtx_buf #(
    parameter integer SESSIONS = 64,
    parameter integer BLOCKS = 2048,
    parameter integer SESSION_W = $clog2(SESSIONS),
    parameter integer BLOCK_W = $clog2(BLOCKS)
) (
    input wire clk,
    input wire rst,
    input wire rst_bus,  // the DMA's reset, which cuts a host segment

    input wire [11:0] cfg_order_reserve,

    // ORDER CREDITS
    input  wire       ord_rsv_req,
    input  wire [1:0] ord_rsv_count,
    output wire       rtb_rsv_ok,
    input  wire       ord_rsv_release,
    input  wire [3:0] ord_rsv_release_count,

    // PATCH-POINT TAP
    input wire        pt_valid,
    input wire [63:0] pt_data,
    /* verilator lint_off UNUSEDSIGNAL */  // bytes are taken by payload position
    input wire [ 7:0] pt_keep,
    input wire [ 1:0] pt_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        pt_first,
    input wire        pt_last,
    input wire        pt_abort,
    input wire        pt_copy,
    input wire [ 6:0] pt_payload_pos,
    input wire [ 8:0] pt_payload_len,
    input wire [ 5:0] pt_session,
    input wire [15:0] pt_payload_sum,

    // TRANSMIT EVENTS
    input wire        bld_txe_valid,
    input wire [ 5:0] bld_txe_session,
    input wire [ 2:0] bld_txe_kind,
    input wire [ 7:0] bld_txe_flags,
    input wire [31:0] bld_txe_seq,
    input wire        bld_txe_good,

    // ENGINE
    input wire        eng_una_valid,
    input wire [ 5:0] eng_una_session,
    input wire [31:0] eng_una,
    input wire        eng_reset_stb,
    input wire [ 5:0] eng_reset_session,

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
    input  wire         dma_dat_error,

    // SCHEDULER
    output wire [SESSIONS-1:0] rtb_host_pending,
    output wire [SESSIONS-1:0] rtb_host_behind,
    input  wire [         5:0] sch_host_session,
    output wire [        10:0] rtb_host_head_len,

    // SEGMENT LOOKUP
    input  wire        bld_seg_req,
    input  wire [ 5:0] bld_seg_session,
    input  wire        bld_seg_kind,
    output wire        rtb_seg_ack,
    output wire        rtb_seg_found,
    output wire [31:0] rtb_seg_seq,
    output wire [10:0] rtb_seg_len,
    output wire [15:0] rtb_seg_psum,
    output wire [ 7:0] rtb_seg_flags,
    output wire [10:0] rtb_seg_handle,
    input  wire        bld_seg_start,
    input  wire        bld_seg_cancel,

    // PAYLOAD STREAM
    input  wire        bld_pay_start,
    input  wire [10:0] bld_pay_handle,
    input  wire [10:0] bld_pay_len,
    output wire        rtb_pay_valid,
    output wire [63:0] rtb_pay_data,
    output wire        rtb_pay_last
);

  `include "mst_defs.vh"

  localparam integer COUNT_W = BLOCK_W + 1;
  localparam integer ROW_ADDR_W = BLOCK_W + 2;
  localparam integer INFO_W = 11 + 8 + 16 + 4;  // length, flags, sum, blocks

  // FREE LIST AND CREDITS
  // Every ready, valid and credit output is low while rst is high.
  wire rsv_ok_int;
  wire dma_seg_ready_int;
  wire dma_dat_ready_int;
  wire seg_ack;
  wire pay_valid_reg;

  assign rtb_rsv_ok    = rsv_ok_int && !rst;
  assign dma_seg_ready = dma_seg_ready_int && !rst;
  assign dma_dat_ready = dma_dat_ready_int && !rst;
  assign rtb_seg_ack   = seg_ack && !rst;
  assign rtb_pay_valid = pay_valid_reg && !rst;

  wire               alloc_valid;
  wire [BLOCK_W-1:0] alloc_block;
  wire               copy_take;
  wire               copy_want;
  wire               dma_take;
  wire [        3:0] dma_book_count;
  wire               dma_book_ok;
  wire               dma_book;
  wire               dma_unbook;
  wire [        3:0] dma_unbook_count;
  wire               chain_valid;
  wire               chain_ready;
  wire [BLOCK_W-1:0] chain_first;
  wire [        3:0] chain_count;
  wire               walk_rd_en;
  wire [BLOCK_W-1:0] walk_rd_addr;
  wire [BLOCK_W-1:0] walk_rd_data;
  wire               credit_consume;
  wire               copy_drop;
  wire [        1:0] copy_count;

  mst_rtx_free #(
      .BLOCKS (BLOCKS),
      .BLOCK_W(BLOCK_W),
      .COUNT_W(COUNT_W)
  ) u_free (
      .clk                  (clk),
      .rst                  (rst),
      .cfg_order_reserve    (cfg_order_reserve[COUNT_W-1:0]),
      .ord_rsv_req          (ord_rsv_req),
      .ord_rsv_count        (ord_rsv_count),
      .rtb_rsv_ok           (rsv_ok_int),
      .ord_rsv_release      (ord_rsv_release),
      .ord_rsv_release_count(ord_rsv_release_count),
      .credit_consume       (credit_consume),
      .copy_drop            (copy_drop),
      .copy_count           (copy_count),
      .alloc_valid          (alloc_valid),
      .alloc_block          (alloc_block),
      .copy_take            (copy_take),
      .dma_take             (dma_take),
      .dma_book_count       (dma_book_count),
      .dma_book_ok          (dma_book_ok),
      .dma_book             (dma_book),
      .dma_unbook           (dma_unbook),
      .dma_unbook_count     (dma_unbook_count),
      .chain_valid          (chain_valid),
      .chain_ready          (chain_ready),
      .chain_first          (chain_first),
      .chain_count          (chain_count),
      .next_rd_en           (walk_rd_en),
      .next_rd_addr         (walk_rd_addr),
      .next_rd_data         (walk_rd_data)
  );

  // ORDER COPY AND DMA INGEST
  wire                  copy_link_en;
  wire [   BLOCK_W-1:0] copy_link_addr;
  wire [   BLOCK_W-1:0] copy_link_data;
  wire                  copy_wr_req;
  wire [ROW_ADDR_W-1:0] copy_wr_row;
  wire [         255:0] copy_wr_data;
  wire                  copy_wr_grant;
  wire                  copy_done;
  wire                  copy_done_take;
  wire                  copy_done_aborted;
  wire [           5:0] copy_done_session;
  wire [           8:0] copy_done_len;
  wire [          15:0] copy_done_psum;
  wire [   BLOCK_W-1:0] copy_done_first;
  wire [           1:0] copy_done_count;

  mst_rtx_copy #(
      .BLOCK_W(BLOCK_W)
  ) u_copy (
      .clk           (clk),
      .rst           (rst),
      .pt_valid      (pt_valid),
      .pt_data       (pt_data),
      .pt_first      (pt_first),
      .pt_last       (pt_last),
      .pt_abort      (pt_abort),
      .pt_copy       (pt_copy),
      .pt_payload_pos(pt_payload_pos),
      .pt_payload_len(pt_payload_len),
      .pt_session    (pt_session),
      .pt_payload_sum(pt_payload_sum),
      .copy_want     (copy_want),
      .alloc_valid   (alloc_valid),
      .alloc_block   (alloc_block),
      .copy_take     (copy_take),
      .link_wr_en    (copy_link_en),
      .link_wr_addr  (copy_link_addr),
      .link_wr_data  (copy_link_data),
      .row_wr_req    (copy_wr_req),
      .row_wr_row    (copy_wr_row),
      .row_wr_data   (copy_wr_data),
      .row_wr_grant  (copy_wr_grant),
      .done_valid    (copy_done),
      .done_take     (copy_done_take),
      .done_aborted  (copy_done_aborted),
      .done_session  (copy_done_session),
      .done_len      (copy_done_len),
      .done_psum     (copy_done_psum),
      .done_first    (copy_done_first),
      .done_count    (copy_done_count)
  );

  wire                  dma_link_en;
  wire [   BLOCK_W-1:0] dma_link_addr;
  wire [   BLOCK_W-1:0] dma_link_data;
  wire                  dma_wr_req;
  wire [ROW_ADDR_W-1:0] dma_wr_row;
  wire [         255:0] dma_wr_data;
  wire                  dma_wr_grant;
  wire                  dma_done;
  wire                  dma_done_take;
  wire [           5:0] dma_done_session;
  wire [          10:0] dma_done_len;
  wire [           7:0] dma_done_flags;
  wire [          15:0] dma_done_psum;
  wire [   BLOCK_W-1:0] dma_done_first;
  wire [           3:0] dma_done_count;
  wire                  dma_done_stale;

  mst_rtx_dma_in #(
      .BLOCK_W(BLOCK_W)
  ) u_dma_in (
      .clk            (clk),
      .rst            (rst),
      .abandon        (rst_bus),
      .dma_seg_valid  (dma_seg_valid),
      .dma_seg_ready  (dma_seg_ready_int),
      .dma_seg_session(dma_seg_session),
      .dma_seg_len    (dma_seg_len),
      .dma_seg_flags  (dma_seg_flags),
      .dma_dat_valid  (dma_dat_valid),
      .dma_dat_ready  (dma_dat_ready_int),
      .dma_dat_data   (dma_dat_data),
      .dma_dat_last   (dma_dat_last),
      .dma_dat_error  (dma_dat_error),
      .flush_stb      (eng_reset_stb),
      .flush_session  (eng_reset_session),
      .book_count     (dma_book_count),
      .book_ok        (dma_book_ok),
      .book           (dma_book),
      .unbook         (dma_unbook),
      .unbook_count   (dma_unbook_count),
      .alloc_valid    (alloc_valid),
      .alloc_block    (alloc_block),
      .copy_want      (copy_want),
      .dma_take       (dma_take),
      .link_wr_en     (dma_link_en),
      .link_wr_addr   (dma_link_addr),
      .link_wr_data   (dma_link_data),
      .row_wr_req     (dma_wr_req),
      .row_wr_row     (dma_wr_row),
      .row_wr_data    (dma_wr_data),
      .row_wr_grant   (dma_wr_grant),
      .done_valid     (dma_done),
      .done_take      (dma_done_take),
      .done_session   (dma_done_session),
      .done_len       (dma_done_len),
      .done_flags     (dma_done_flags),
      .done_psum      (dma_done_psum),
      .done_first     (dma_done_first),
      .done_count     (dma_done_count),
      .done_stale     (dma_done_stale)
  );

  // BLOCK NEXT POINTERS
  // The chain walker has this copy and the payload stream one of its own. Copy and DMA
  // take blocks from one port, so at most one of them writes a pointer in a cycle.
  // Every block and segment table is a one-port macro whose writes wait behind its reads.
  // The access rates keep each write queue from filling, and the bound checker asserts it.
  localparam integer TABLE_QUEUE = 2;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] table_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire               next_wr_en = copy_link_en || dma_link_en;
  wire [BLOCK_W-1:0] next_wr_addr = copy_link_en ? copy_link_addr : dma_link_addr;
  wire [BLOCK_W-1:0] next_wr_data = copy_link_en ? copy_link_data : dma_link_data;

  mst_ram_queued #(
      .WIDTH(BLOCK_W),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_next_walk (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (next_wr_en),
      .wr_addr (next_wr_addr),
      .wr_data (next_wr_data),
      .wr_ready(table_wr_ready[0]),
      .rd_en   (walk_rd_en),
      .rd_addr (walk_rd_addr),
      .rd_data (walk_rd_data)
  );

  // SEGMENT TABLES (indexed by first block)
  // Sequence and info tables have a copy for the list sequencer and one for lookups.
  wire               seq_wr_en;
  wire [BLOCK_W-1:0] seq_wr_addr;
  wire [       31:0] seq_wr_data;
  wire               info_wr_en;
  wire [BLOCK_W-1:0] info_wr_addr;
  wire [ INFO_W-1:0] info_wr_data;
  wire               link_wr_en;
  wire [BLOCK_W-1:0] link_wr_addr;
  wire [BLOCK_W-1:0] link_wr_data;
  wire               list_rd_en;
  wire [BLOCK_W-1:0] list_rd_addr;
  wire [       31:0] list_seq;
  wire [ INFO_W-1:0] list_info;
  wire [BLOCK_W-1:0] list_link;
  wire               look_rd_en;
  wire [BLOCK_W-1:0] look_rd_addr;
  wire [       31:0] look_seq;
  wire [ INFO_W-1:0] look_info;

  mst_ram_queued #(
      .WIDTH(32),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_seq_list (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (seq_wr_en),
      .wr_addr (seq_wr_addr),
      .wr_data (seq_wr_data),
      .wr_ready(table_wr_ready[1]),
      .rd_en   (list_rd_en),
      .rd_addr (list_rd_addr),
      .rd_data (list_seq)
  );

  mst_ram_queued #(
      .WIDTH(32),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_seq_look (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (seq_wr_en),
      .wr_addr (seq_wr_addr),
      .wr_data (seq_wr_data),
      .wr_ready(table_wr_ready[2]),
      .rd_en   (look_rd_en),
      .rd_addr (look_rd_addr),
      .rd_data (look_seq)
  );

  mst_ram_queued #(
      .WIDTH(INFO_W),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_info_list (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (info_wr_en),
      .wr_addr (info_wr_addr),
      .wr_data (info_wr_data),
      .wr_ready(table_wr_ready[3]),
      .rd_en   (list_rd_en),
      .rd_addr (list_rd_addr),
      .rd_data (list_info)
  );

  mst_ram_queued #(
      .WIDTH(INFO_W),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_info_look (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (info_wr_en),
      .wr_addr (info_wr_addr),
      .wr_data (info_wr_data),
      .wr_ready(table_wr_ready[4]),
      .rd_en   (look_rd_en),
      .rd_addr (look_rd_addr),
      .rd_data (look_info)
  );

  mst_ram_queued #(
      .WIDTH(BLOCK_W),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_link (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (link_wr_en),
      .wr_addr (link_wr_addr),
      .wr_data (link_wr_data),
      .wr_ready(table_wr_ready[5]),
      .rd_en   (list_rd_en),
      .rd_addr (list_rd_addr),
      .rd_data (list_link)
  );

  // TRANSMIT EVENTS
  wire                 do_host;
  wire                 do_order;
  wire                 order_evt;
  wire                 order_good;
  wire [         31:0] order_seq;
  wire [          7:0] order_flags;
  wire                 order_stale;
  wire                 host_evt;
  wire [SESSION_W-1:0] host_session;
  wire [         31:0] host_seq;
  wire [ SESSIONS-1:0] sent_valid;
  wire [ SESSIONS-1:0] pend_valid;
  wire [ SESSIONS-1:0] pend_loading;
  wire [ SESSIONS-1:0] popping;
  wire [ SESSIONS-1:0] flush_req;

  mst_rtx_events #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_events (
      .clk              (clk),
      .rst              (rst),
      .pt_valid         (pt_valid),
      .pt_first         (pt_first),
      .pt_abort         (pt_abort),
      .pt_copy          (pt_copy),
      .pt_session       (pt_session),
      .bld_txe_valid    (bld_txe_valid),
      .bld_txe_session  (bld_txe_session),
      .bld_txe_kind     (bld_txe_kind),
      .bld_txe_flags    (bld_txe_flags),
      .bld_txe_seq      (bld_txe_seq),
      .bld_txe_good     (bld_txe_good),
      .eng_reset_stb    (eng_reset_stb),
      .eng_reset_session(eng_reset_session),
      .do_order         (do_order),
      .do_host          (do_host),
      .pend_valid       (pend_valid),
      .flush_req        (flush_req),
      .order_evt        (order_evt),
      .order_good       (order_good),
      .order_seq        (order_seq),
      .order_flags      (order_flags),
      .order_stale      (order_stale),
      .host_evt         (host_evt),
      .host_session     (host_session),
      .host_seq         (host_seq)
  );

  // LIST SEQUENCER
  wire                 prep_pin_valid;
  wire [  BLOCK_W-1:0] prep_pin_block;
  wire [SESSION_W-1:0] prep_pin_session;
  wire                 prep_pin_retx;
  wire                 send_pin_valid;
  wire [  BLOCK_W-1:0] send_pin_block;
  wire [SESSION_W-1:0] send_pin_session;
  wire                 send_pin_retx;
  wire                 stream_valid;
  wire [  BLOCK_W-1:0] stream_block;
  wire [SESSION_W-1:0] stream_session;
  wire                 stream_retx;
  wire                 look_valid;
  wire [SESSION_W-1:0] look_session;
  wire                 look_kind;
  wire [  BLOCK_W-1:0] look_sent_head;
  wire [  BLOCK_W-1:0] look_pend_head;

  assign copy_count = copy_done_count;

  mst_rtx_lists #(
      .SESSIONS (SESSIONS),
      .BLOCK_W  (BLOCK_W),
      .INFO_W   (INFO_W),
      .SESSION_W(SESSION_W)
  ) u_lists (
      .clk              (clk),
      .rst              (rst),
      .eng_una_valid    (eng_una_valid),
      .eng_una_session  (eng_una_session),
      .eng_una          (eng_una),
      .eng_reset_stb    (eng_reset_stb),
      .eng_reset_session(eng_reset_session),
      .order_evt        (order_evt),
      .order_good       (order_good),
      .order_seq        (order_seq),
      .order_flags      (order_flags),
      .order_stale      (order_stale),
      .host_evt         (host_evt),
      .host_session     (host_session),
      .host_seq         (host_seq),
      .do_host          (do_host),
      .do_order         (do_order),
      .copy_done        (copy_done),
      .copy_done_take   (copy_done_take),
      .copy_done_aborted(copy_done_aborted),
      .copy_done_session(copy_done_session),
      .copy_done_len    (copy_done_len),
      .copy_done_psum   (copy_done_psum),
      .copy_done_first  (copy_done_first),
      .copy_done_count  (copy_done_count),
      .credit_consume   (credit_consume),
      .copy_drop        (copy_drop),
      .dma_done         (dma_done),
      .dma_done_take    (dma_done_take),
      .dma_done_session (dma_done_session),
      .dma_done_len     (dma_done_len),
      .dma_done_flags   (dma_done_flags),
      .dma_done_psum    (dma_done_psum),
      .dma_done_first   (dma_done_first),
      .dma_done_count   (dma_done_count),
      .dma_done_stale   (dma_done_stale),
      .chain_valid      (chain_valid),
      .chain_ready      (chain_ready),
      .chain_first      (chain_first),
      .chain_count      (chain_count),
      .prep_pin_valid   (prep_pin_valid),
      .prep_pin_block   (prep_pin_block),
      .prep_pin_session (prep_pin_session),
      .prep_pin_retx    (prep_pin_retx),
      .send_pin_valid   (send_pin_valid),
      .send_pin_block   (send_pin_block),
      .send_pin_session (send_pin_session),
      .send_pin_retx    (send_pin_retx),
      .stream_valid     (stream_valid),
      .stream_block     (stream_block),
      .stream_session   (stream_session),
      .stream_retx      (stream_retx),
      .bld_pay_start    (bld_pay_start),
      .bld_pay_handle   (bld_pay_handle[BLOCK_W-1:0]),
      .look_valid       (look_valid),
      .look_session     (look_session),
      .look_kind        (look_kind),
      .look_sent_head   (look_sent_head),
      .look_pend_head   (look_pend_head),
      .sent_valid       (sent_valid),
      .pend_valid       (pend_valid),
      .pend_loading     (pend_loading),
      .popping          (popping),
      .flush_req        (flush_req),
      .rtb_host_pending (rtb_host_pending),
      .rtb_host_behind  (rtb_host_behind),
      .sch_host_session (sch_host_session),
      .rtb_host_head_len(rtb_host_head_len),
      .seq_wr_en        (seq_wr_en),
      .seq_wr_addr      (seq_wr_addr),
      .seq_wr_data      (seq_wr_data),
      .info_wr_en       (info_wr_en),
      .info_wr_addr     (info_wr_addr),
      .info_wr_data     (info_wr_data),
      .link_wr_en       (link_wr_en),
      .link_wr_addr     (link_wr_addr),
      .link_wr_data     (link_wr_data),
      .list_rd_en       (list_rd_en),
      .list_rd_addr     (list_rd_addr),
      .list_seq         (list_seq),
      .list_info        (list_info),
      .list_link        (list_link)
  );

  // SEGMENT LOOKUP
  mst_rtx_lookup #(
      .SESSIONS (SESSIONS),
      .BLOCK_W  (BLOCK_W),
      .INFO_W   (INFO_W),
      .SESSION_W(SESSION_W)
  ) u_lookup (
      .clk              (clk),
      .rst              (rst),
      .bld_seg_req      (bld_seg_req),
      .bld_seg_session  (bld_seg_session),
      .bld_seg_kind     (bld_seg_kind),
      .seg_ack          (seg_ack),
      .rtb_seg_found    (rtb_seg_found),
      .rtb_seg_seq      (rtb_seg_seq),
      .rtb_seg_len      (rtb_seg_len),
      .rtb_seg_psum     (rtb_seg_psum),
      .rtb_seg_flags    (rtb_seg_flags),
      .rtb_seg_handle   (rtb_seg_handle),
      .bld_seg_start    (bld_seg_start),
      .bld_seg_cancel   (bld_seg_cancel),
      .bld_pay_start    (bld_pay_start),
      .bld_pay_handle   (bld_pay_handle[BLOCK_W-1:0]),
      .pay_valid        (pay_valid_reg),
      .pay_last         (rtb_pay_last),
      .bld_txe_valid    (bld_txe_valid),
      .bld_txe_kind     (bld_txe_kind),
      .eng_reset_stb    (eng_reset_stb),
      .eng_reset_session(eng_reset_session),
      .do_host          (do_host),
      .host_session     (host_session),
      .sent_valid       (sent_valid),
      .pend_valid       (pend_valid),
      .pend_loading     (pend_loading),
      .popping          (popping),
      .flush_req        (flush_req),
      .look_valid       (look_valid),
      .look_session     (look_session),
      .look_kind        (look_kind),
      .look_sent_head   (look_sent_head),
      .look_pend_head   (look_pend_head),
      .look_rd_en       (look_rd_en),
      .look_rd_addr     (look_rd_addr),
      .look_seq         (look_seq),
      .look_info        (look_info),
      .prep_pin_valid   (prep_pin_valid),
      .prep_pin_block   (prep_pin_block),
      .prep_pin_session (prep_pin_session),
      .prep_pin_retx    (prep_pin_retx),
      .send_pin_valid   (send_pin_valid),
      .send_pin_block   (send_pin_block),
      .send_pin_session (send_pin_session),
      .send_pin_retx    (send_pin_retx),
      .stream_valid     (stream_valid),
      .stream_block     (stream_block),
      .stream_session   (stream_session),
      .stream_retx      (stream_retx)
  );

  // PAYLOAD STREAM AND DATA BANKS
  mst_rtx_banks #(
      .BLOCKS (BLOCKS),
      .BLOCK_W(BLOCK_W)
  ) u_banks (
      .clk           (clk),
      .rst           (rst),
      .bld_pay_start (bld_pay_start),
      .bld_pay_handle(bld_pay_handle[BLOCK_W-1:0]),
      .bld_pay_len   (bld_pay_len),
      .pay_valid     (pay_valid_reg),
      .pay_data      (rtb_pay_data),
      .pay_last      (rtb_pay_last),
      .next_wr_en    (next_wr_en),
      .next_wr_addr  (next_wr_addr),
      .next_wr_data  (next_wr_data),
      .copy_wr_req   (copy_wr_req),
      .copy_wr_row   (copy_wr_row),
      .copy_wr_data  (copy_wr_data),
      .copy_wr_grant (copy_wr_grant),
      .dma_wr_req    (dma_wr_req),
      .dma_wr_row    (dma_wr_row),
      .dma_wr_data   (dma_wr_data),
      .dma_wr_grant  (dma_wr_grant)
  );

endmodule
