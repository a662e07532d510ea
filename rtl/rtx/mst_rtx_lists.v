// List sequencer of the retransmit store: per-session sent and pending lists, releases and flushes.
module mst_rtx_lists #(
    parameter integer SESSIONS = 64,
    parameter integer BLOCK_W = 11,
    parameter integer INFO_W = 39,
    parameter integer SESSION_W = $clog2(SESSIONS)
) (
    input wire clk,
    input wire rst,

    // ENGINE
    input wire        eng_una_valid,
    input wire [ 5:0] eng_una_session,
    input wire [31:0] eng_una,
    input wire        eng_reset_stb,
    input wire [ 5:0] eng_reset_session,

    // TRANSMIT EVENTS
    input  wire                 order_evt,
    input  wire                 order_good,
    input  wire [         31:0] order_seq,
    input  wire [          7:0] order_flags,
    input  wire                 order_stale,
    input  wire                 host_evt,
    input  wire [SESSION_W-1:0] host_session,
    input  wire [         31:0] host_seq,
    output wire                 do_host,
    output wire                 do_order,

    // ORDER COPIES
    input  wire               copy_done,
    output wire               copy_done_take,
    input  wire               copy_done_aborted,
    input  wire [        5:0] copy_done_session,
    input  wire [        8:0] copy_done_len,
    input  wire [       15:0] copy_done_psum,
    input  wire [BLOCK_W-1:0] copy_done_first,
    input  wire [        1:0] copy_done_count,
    output wire               credit_consume,
    output wire               copy_drop,

    // HOST SEGMENTS
    input  wire               dma_done,
    output wire               dma_done_take,
    input  wire [        5:0] dma_done_session,
    input  wire [       10:0] dma_done_len,
    input  wire [        7:0] dma_done_flags,
    input  wire [       15:0] dma_done_psum,
    input  wire [BLOCK_W-1:0] dma_done_first,
    input  wire [        3:0] dma_done_count,
    input  wire               dma_done_stale,

    // CHAINS TO THE FREE LIST
    output wire               chain_valid,
    input  wire               chain_ready,
    output wire [BLOCK_W-1:0] chain_first,
    output wire [        3:0] chain_count,

    // PINS AND LOOKUP
    input  wire                 prep_pin_valid,
    input  wire [  BLOCK_W-1:0] prep_pin_block,
    input  wire [SESSION_W-1:0] prep_pin_session,
    input  wire                 prep_pin_retx,
    input  wire                 send_pin_valid,
    input  wire [  BLOCK_W-1:0] send_pin_block,
    input  wire [SESSION_W-1:0] send_pin_session,
    input  wire                 send_pin_retx,
    input  wire                 stream_valid,
    input  wire [  BLOCK_W-1:0] stream_block,
    input  wire [SESSION_W-1:0] stream_session,
    input  wire                 stream_retx,
    input  wire                 bld_pay_start,
    input  wire [  BLOCK_W-1:0] bld_pay_handle,
    input  wire                 look_valid,
    input  wire [SESSION_W-1:0] look_session,
    input  wire                 look_kind,
    output wire [  BLOCK_W-1:0] look_sent_head,
    output wire [  BLOCK_W-1:0] look_pend_head,

    // LIST STATE
    output wire [SESSIONS-1:0] sent_valid,
    output wire [SESSIONS-1:0] pend_valid,
    output wire [SESSIONS-1:0] pend_loading,
    output wire [SESSIONS-1:0] popping,
    output wire [SESSIONS-1:0] flush_req,

    // SCHEDULER
    output wire [SESSIONS-1:0] rtb_host_pending,
    output wire [SESSIONS-1:0] rtb_host_behind,
    input  wire [         5:0] sch_host_session,
    output wire [        10:0] rtb_host_head_len,

    // SEGMENT TABLES
    output reg                seq_wr_en,
    output reg  [BLOCK_W-1:0] seq_wr_addr,
    output reg  [       31:0] seq_wr_data,
    output reg                info_wr_en,
    output reg  [BLOCK_W-1:0] info_wr_addr,
    output reg  [ INFO_W-1:0] info_wr_data,
    output reg                link_wr_en,
    output reg  [BLOCK_W-1:0] link_wr_addr,
    output reg  [BLOCK_W-1:0] link_wr_data,
    output reg                list_rd_en,
    output reg  [BLOCK_W-1:0] list_rd_addr,
    input  wire [       31:0] list_seq,
    /* verilator lint_off UNUSEDSIGNAL */  // list updates need only the length and block count
    input  wire [ INFO_W-1:0] list_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [BLOCK_W-1:0] list_link
);

  localparam [SESSION_W-1:0] SESSION_ZERO = {SESSION_W{1'b0}};
  localparam [31:0] HALF_SPACE = 32'h8000_0000;

  function seq_passed;
    input [31:0] una;
    input [31:0] seq;
    input [10:0] len;
    reg [31:0] distance;
    begin
      distance   = una - seq;
      seq_passed = distance >= {21'd0, len} && distance < HALF_SPACE;
    end
  endfunction

  // PER-SESSION LIST HEADS
  reg [SESSIONS-1:0] sent_valid_reg;
  reg [ BLOCK_W-1:0] sent_head_reg                                                   [0:SESSIONS-1];
  reg [ BLOCK_W-1:0] sent_tail_reg                                                   [0:SESSIONS-1];
  reg [        31:0] sent_head_seq_reg                                               [0:SESSIONS-1];
  reg [        10:0] sent_head_len_reg                                               [0:SESSIONS-1];
  reg [         3:0] sent_head_count_reg                                             [0:SESSIONS-1];
  reg [        31:0] una_reg                                                         [0:SESSIONS-1];
  reg [SESSIONS-1:0] release_due_reg;  // head segment acknowledged
  reg [SESSIONS-1:0] una_known_reg;  // an update has arrived since reset
  reg [SESSIONS-1:0] pend_valid_reg;
  reg [SESSIONS-1:0] pend_loading_reg;
  reg [SESSIONS-1:0] flush_req_reg;  // reset seen, lists not yet detached
  reg [ BLOCK_W-1:0] pend_head_reg                                                   [0:SESSIONS-1];
  reg [ BLOCK_W-1:0] pend_tail_reg                                                   [0:SESSIONS-1];
  reg [        10:0] pend_head_len_reg                                               [0:SESSIONS-1];
  reg [SESSIONS-1:0] host_pending_reg;  // pending, not loading and not being flushed
  reg [SESSIONS-1:0] pend_behind_reg;  // more than the head pending
  reg [SESSIONS-1:0] host_behind_reg;  // behind the head or loading, not flushed

  assign rtb_host_pending  = rst ? {SESSIONS{1'b0}} : host_pending_reg;
  assign rtb_host_behind   = host_behind_reg;
  assign rtb_host_head_len = pend_head_len_reg[sch_host_session[SESSION_W-1:0]];

  // DETACHED LISTS
  // A reset moves the session's sent and pending lists onto one chain of segments that is
  // walked in the background, so the session can reopen at once with empty lists.
  reg               flush_valid_reg;
  reg [BLOCK_W-1:0] flush_cur_reg;
  reg [BLOCK_W-1:0] flush_tail_reg;
  reg [BLOCK_W-1:0] join_tail_reg;  // sent tail to link to the pending head
  reg [BLOCK_W-1:0] join_head_reg;

  // LIST SEQUENCER
  localparam [2:0] OP_IDLE = 3'd0;
  localparam [2:0] OP_HOST_LINK = 3'd1;  // pending list pop, link read in flight
  localparam [2:0] OP_HOST_INFO = 3'd2;  // new pending head, info read in flight
  localparam [2:0] OP_SENT_LINK = 3'd3;  // sent list pop, link read in flight
  localparam [2:0] OP_SENT_INFO = 3'd4;  // new sent head, seq and info read in flight
  localparam [2:0] OP_FLUSH_JOIN = 3'd5;  // pending list linked behind the sent list
  localparam [2:0] OP_FLUSH_READ = 3'd6;  // detached segment, link and info read in flight

  reg [          2:0] op_reg;
  reg [SESSION_W-1:0] op_session_reg;
  reg [ SESSIONS-1:0] popping_reg;

  assign sent_valid = sent_valid_reg;
  assign pend_valid = pend_valid_reg;
  assign pend_loading = pend_loading_reg;
  assign popping = popping_reg;
  assign flush_req = flush_req_reg;
  assign look_sent_head = sent_head_reg[look_session];
  assign look_pend_head = pend_head_reg[look_session];

  // next session to release: lowest with an acknowledged head that is not pinned
  reg     [ SESSIONS-1:0] release_ready;
  reg                     release_any;
  reg     [SESSION_W-1:0] release_session;
  integer                 r;
  always @(*) begin
    release_ready = release_due_reg;
    // A retransmission pin holds back its whole session. Its segment is the session's head, so
    // this is the head comparison without its timing. A host segment is not on the sent list.
    if (prep_pin_valid && prep_pin_retx) begin
      release_ready[prep_pin_session] = 1'b0;
    end
    if (send_pin_valid && send_pin_retx) begin
      release_ready[send_pin_session] = 1'b0;
    end
    // The stream of an aborted frame runs on after its event.
    if (stream_valid && stream_retx) begin
      release_ready[stream_session] = 1'b0;
    end
    if (look_valid && look_kind) begin
      release_ready[look_session] = 1'b0;
    end
    release_any = release_ready != {SESSIONS{1'b0}};
    release_session = SESSION_ZERO;
    for (r = SESSIONS - 1; r >= 0; r = r - 1) begin
      if (release_ready[r]) begin
        release_session = r[SESSION_W-1:0];
      end
    end
  end

  // next session to detach
  reg                     detach_any;
  reg     [SESSION_W-1:0] detach_session;
  integer                 d;
  always @(*) begin
    detach_any = flush_req_reg != {SESSIONS{1'b0}};
    detach_session = SESSION_ZERO;
    for (d = SESSIONS - 1; d >= 0; d = d - 1) begin
      if (flush_req_reg[d]) begin
        detach_session = d[SESSION_W-1:0];
      end
    end
  end

  wire [SESSION_W-1:0] copy_session = copy_done_session[SESSION_W-1:0];
  wire [SESSION_W-1:0] dma_session = dma_done_session[SESSION_W-1:0];
  wire [SESSION_W-1:0] reset_session = eng_reset_session[SESSION_W-1:0];
  wire order_good_copy = order_good && !copy_done_aborted;
  wire order_keep = order_good_copy && !order_stale;

  // A detached segment waits while a lookup has handed it out or its payload streams.
  wire flush_pinned = prep_pin_valid && prep_pin_block == flush_cur_reg
      || send_pin_valid && send_pin_block == flush_cur_reg
      || stream_valid && stream_block == flush_cur_reg
      || bld_pay_start && bld_pay_handle == flush_cur_reg;

  // Sequencer priorities. A detach comes after a waiting host event so that the moved head
  // is detached with its list.
  wire op_idle = op_reg == OP_IDLE;
  assign do_host = op_idle && host_evt;
  wire do_detach = op_idle && !do_host && detach_any;
  assign do_order = op_idle && !do_host && !do_detach && order_evt && copy_done
      && (order_keep || chain_ready);
  wire do_dma = op_idle && !do_host && !do_detach && !do_order && dma_done
      && (!dma_done_stale || chain_ready);
  wire do_release = op_idle && !do_host && !do_detach && !do_order && !do_dma && release_any
      && chain_ready;
  wire do_flush = op_idle && !do_host && !do_detach && !do_order && !do_dma && !release_any
      && flush_valid_reg && chain_ready && !flush_pinned;

  assign copy_done_take = do_order;
  assign dma_done_take  = do_dma;
  wire order_append = do_order && order_keep;
  wire order_discard = do_order && !order_keep;
  wire dma_append = do_dma && !dma_done_stale;
  wire dma_discard = do_dma && dma_done_stale;
  assign credit_consume = do_order && order_good_copy;
  assign copy_drop      = do_order && !order_good_copy;

  // chains back to the free list: dropped copies and DMA segments, released and detached heads
  wire [SESSION_W-1:0] rel_s = release_session;
  wire [3:0] flush_count = list_info[3:0];
  wire flush_push = op_reg == OP_FLUSH_READ && flush_count != 4'd0;
  assign chain_valid = (order_discard && copy_done_count != 2'd0)
      || (dma_discard && dma_done_count != 4'd0) || do_release || flush_push;
  assign chain_first = order_discard ? copy_done_first
      : dma_discard ? dma_done_first : flush_push ? flush_cur_reg : sent_head_reg[rel_s];
  assign chain_count = order_discard ? {2'd0, copy_done_count}
      : dma_discard ? dma_done_count : flush_push ? flush_count : sent_head_count_reg[rel_s];

  // the detached session's lists as one chain
  wire [SESSION_W-1:0] det_s = detach_session;
  wire det_sent = sent_valid_reg[det_s];
  wire det_pend = pend_valid_reg[det_s];
  wire [BLOCK_W-1:0] det_head = det_sent ? sent_head_reg[det_s] : pend_head_reg[det_s];
  wire [BLOCK_W-1:0] det_tail = det_pend ? pend_tail_reg[det_s] : sent_tail_reg[det_s];

  wire [INFO_W-1:0] order_info = {
    {2'd0, copy_done_len}, order_flags, copy_done_psum, {2'd0, copy_done_count}
  };
  wire [INFO_W-1:0] dma_info = {dma_done_len, dma_done_flags, dma_done_psum, dma_done_count};
  wire [SESSION_W-1:0] host_s = host_session;
  wire [BLOCK_W-1:0] host_block = pend_head_reg[host_s];
  wire [10:0] info_len_of_list = list_info[INFO_W-1-:11];
  wire [3:0] info_count_of_list = list_info[3:0];

  // ACKNOWLEDGEMENT INPUT
  // Updates are applied a cycle after the port, so the release logic starts from registers.
  // An update on the edge of its session's reset still belongs to the old connection and is
  // dropped here, as the reset clears what it would have set. The session and value are
  // loaded on every edge without reset, so that rst does not meet the port's hold padding.
  reg una_in_valid_reg;
  reg [SESSION_W-1:0] una_in_session_reg;
  reg [31:0] una_in_reg;

  always @(posedge clk) begin
    if (rst) begin
      una_in_valid_reg <= 1'b0;
    end else begin
      una_in_valid_reg <= eng_una_valid
          && !(eng_reset_stb && reset_session == eng_una_session[SESSION_W-1:0]);
    end
  end

  always @(posedge clk) begin
    una_in_session_reg <= eng_una_session[SESSION_W-1:0];
    una_in_reg         <= eng_una;
  end

  // una as seen on this edge, for a head that changes on it
  function [31:0] una_now;
    input [SESSION_W-1:0] session;
    begin
      una_now = (una_in_valid_reg && una_in_session_reg == session) ? una_in_reg : una_reg[session];
    end
  endfunction

  // A session whose SND.UNA is not known yet releases nothing.
  function una_seen;
    input [SESSION_W-1:0] session;
    begin
      una_seen = una_known_reg[session] || (una_in_valid_reg && una_in_session_reg == session);
    end
  endfunction

  // Table writes
  always @(*) begin
    seq_wr_en    = 1'b0;
    seq_wr_addr  = copy_done_first;
    seq_wr_data  = order_seq;
    info_wr_en   = 1'b0;
    info_wr_addr = copy_done_first;
    info_wr_data = order_info;
    link_wr_en   = 1'b0;
    link_wr_addr = {BLOCK_W{1'b0}};
    link_wr_data = {BLOCK_W{1'b0}};
    list_rd_en   = 1'b0;
    list_rd_addr = {BLOCK_W{1'b0}};
    if (do_host) begin
      seq_wr_en    = 1'b1;
      seq_wr_addr  = host_block;
      seq_wr_data  = host_seq;
      link_wr_en   = sent_valid_reg[host_s];
      link_wr_addr = sent_tail_reg[host_s];
      link_wr_data = host_block;
      list_rd_en   = pend_head_reg[host_s] != pend_tail_reg[host_s];
      list_rd_addr = host_block;
    end else if (order_append) begin
      seq_wr_en    = 1'b1;
      info_wr_en   = 1'b1;
      link_wr_en   = sent_valid_reg[copy_session];
      link_wr_addr = sent_tail_reg[copy_session];
      link_wr_data = copy_done_first;
    end else if (do_detach) begin
      link_wr_en   = flush_valid_reg && (det_sent || det_pend);
      link_wr_addr = flush_tail_reg;
      link_wr_data = det_head;
    end else if (dma_append) begin
      info_wr_en   = 1'b1;
      info_wr_addr = dma_done_first;
      info_wr_data = dma_info;
      link_wr_en   = pend_valid_reg[dma_session];
      link_wr_addr = pend_tail_reg[dma_session];
      link_wr_data = dma_done_first;
    end else if (do_release) begin
      list_rd_en   = sent_head_reg[rel_s] != sent_tail_reg[rel_s];
      list_rd_addr = sent_head_reg[rel_s];
    end else if (do_flush) begin
      list_rd_en   = 1'b1;
      list_rd_addr = flush_cur_reg;
    end
    if (op_reg == OP_FLUSH_JOIN) begin
      link_wr_en   = 1'b1;
      link_wr_addr = join_tail_reg;
      link_wr_data = join_head_reg;
    end
    if (op_reg == OP_HOST_LINK || op_reg == OP_SENT_LINK) begin
      list_rd_en   = 1'b1;
      list_rd_addr = list_link;
    end
  end

  // HOST PENDING FLAGS
  // The pending, loading and flush bits are found before the edge, so that the scheduler's
  // flags can be loaded into host_pending_reg on the same edge.
  reg [SESSIONS-1:0] pend_valid_next;
  reg [SESSIONS-1:0] pend_loading_next;
  reg [SESSIONS-1:0] pend_behind_next;
  reg [SESSIONS-1:0] flush_req_next;

  always @(*) begin
    pend_valid_next   = pend_valid_reg;
    pend_loading_next = pend_loading_reg;
    pend_behind_next  = pend_behind_reg;
    flush_req_next    = flush_req_reg;
    if (op_reg == OP_HOST_INFO) begin
      pend_loading_next[op_session_reg] = 1'b0;
    end
    if (do_host) begin
      if (pend_head_reg[host_s] == pend_tail_reg[host_s]) begin
        pend_valid_next[host_s]  = 1'b0;
        pend_behind_next[host_s] = 1'b0;
      end else begin
        pend_loading_next[host_s] = 1'b1;
      end
    end else if (do_detach) begin
      pend_valid_next[det_s]  = 1'b0;
      pend_behind_next[det_s] = 1'b0;
      flush_req_next[det_s]   = 1'b0;
    end else if (dma_append) begin
      pend_valid_next[dma_session] = 1'b1;
      if (pend_valid_reg[dma_session]) begin
        pend_behind_next[dma_session] = 1'b1;
      end
    end
    if (eng_reset_stb) begin
      flush_req_next[reset_session] = 1'b1;
    end
  end

  // List state
  integer s;
  always @(posedge clk) begin
    if (rst) begin
      op_reg           <= OP_IDLE;
      op_session_reg   <= SESSION_ZERO;
      sent_valid_reg   <= {SESSIONS{1'b0}};
      pend_valid_reg   <= {SESSIONS{1'b0}};
      pend_loading_reg <= {SESSIONS{1'b0}};
      host_pending_reg <= {SESSIONS{1'b0}};
      pend_behind_reg  <= {SESSIONS{1'b0}};
      host_behind_reg  <= {SESSIONS{1'b0}};
      popping_reg      <= {SESSIONS{1'b0}};
      release_due_reg  <= {SESSIONS{1'b0}};
      una_known_reg    <= {SESSIONS{1'b0}};
      flush_req_reg    <= {SESSIONS{1'b0}};
      flush_valid_reg  <= 1'b0;
      flush_cur_reg    <= {BLOCK_W{1'b0}};
      flush_tail_reg   <= {BLOCK_W{1'b0}};
      join_tail_reg    <= {BLOCK_W{1'b0}};
      join_head_reg    <= {BLOCK_W{1'b0}};
      for (s = 0; s < SESSIONS; s = s + 1) begin
        una_reg[s] <= 32'd0;
      end
    end else begin
      pend_valid_reg   <= pend_valid_next;
      pend_loading_reg <= pend_loading_next;
      flush_req_reg    <= flush_req_next;
      host_pending_reg <= pend_valid_next & ~pend_loading_next & ~flush_req_next;
      pend_behind_reg  <= pend_behind_next;
      host_behind_reg  <= (pend_behind_next | pend_loading_next) & ~flush_req_next;

      // acknowledgements
      if (una_in_valid_reg) begin
        una_reg[una_in_session_reg] <= una_in_reg;
        una_known_reg[una_in_session_reg] <= 1'b1;
        release_due_reg[una_in_session_reg] <= sent_valid_reg[una_in_session_reg] && seq_passed(
            una_in_reg, sent_head_seq_reg[una_in_session_reg], sent_head_len_reg[una_in_session_reg]
        );
      end

      case (op_reg)
        OP_HOST_LINK: begin
          // The new head is compared with the tail here and not in pend_behind_next, so that the
          // link read stays off host_behind_reg. The session is still loading on this edge.
          pend_head_reg[op_session_reg] <= list_link;
          pend_behind_reg[op_session_reg] <= list_link != pend_tail_reg[op_session_reg];
          op_reg <= OP_HOST_INFO;
        end
        OP_HOST_INFO: begin
          pend_head_len_reg[op_session_reg] <= info_len_of_list;
          op_reg <= OP_IDLE;
        end
        OP_SENT_LINK: begin
          sent_head_reg[op_session_reg] <= list_link;
          op_reg <= OP_SENT_INFO;
        end
        OP_SENT_INFO: begin
          sent_head_seq_reg[op_session_reg] <= list_seq;
          sent_head_len_reg[op_session_reg] <= info_len_of_list;
          sent_head_count_reg[op_session_reg] <= info_count_of_list;
          release_due_reg[op_session_reg] <= una_seen(
              op_session_reg
          ) && seq_passed(
              una_now(op_session_reg), list_seq, info_len_of_list
          );
          popping_reg[op_session_reg] <= 1'b0;
          op_reg <= OP_IDLE;
        end
        OP_FLUSH_JOIN: begin
          op_reg <= OP_IDLE;
        end
        OP_FLUSH_READ: begin
          if (flush_cur_reg == flush_tail_reg) begin
            flush_valid_reg <= 1'b0;
          end else begin
            flush_cur_reg <= list_link;
          end
          op_reg <= OP_IDLE;
        end
        default: begin
          if (do_host) begin
            // pending head moves to the sent list with its sequence number
            if (sent_valid_reg[host_s]) begin
              sent_tail_reg[host_s] <= host_block;
            end else begin
              sent_valid_reg[host_s] <= 1'b1;
              sent_head_reg[host_s] <= host_block;
              sent_tail_reg[host_s] <= host_block;
              sent_head_seq_reg[host_s] <= host_seq;
              sent_head_len_reg[host_s] <= pend_head_len_reg[host_s];
              sent_head_count_reg[host_s] <= pend_head_len_reg[host_s][10:7]
                  + {3'd0, pend_head_len_reg[host_s][6:0] != 7'd0};
              release_due_reg[host_s] <= una_seen(
                  host_s
              ) && seq_passed(
                  una_now(host_s), host_seq, pend_head_len_reg[host_s]
              );
            end
            if (pend_head_reg[host_s] != pend_tail_reg[host_s]) begin
              op_session_reg <= host_s;
              op_reg <= OP_HOST_LINK;
            end
          end else if (order_append) begin
            if (sent_valid_reg[copy_session]) begin
              sent_tail_reg[copy_session] <= copy_done_first;
            end else begin
              sent_valid_reg[copy_session] <= 1'b1;
              sent_head_reg[copy_session] <= copy_done_first;
              sent_tail_reg[copy_session] <= copy_done_first;
              sent_head_seq_reg[copy_session] <= order_seq;
              sent_head_len_reg[copy_session] <= {2'd0, copy_done_len};
              sent_head_count_reg[copy_session] <= {2'd0, copy_done_count};
              release_due_reg[copy_session] <= una_seen(
                  copy_session
              ) && seq_passed(
                  una_now(copy_session), order_seq, {2'd0, copy_done_len}
              );
            end
          end else if (do_detach) begin
            sent_valid_reg[det_s]  <= 1'b0;
            release_due_reg[det_s] <= 1'b0;
            if (det_sent || det_pend) begin
              flush_tail_reg <= det_tail;
              if (!flush_valid_reg) begin
                flush_valid_reg <= 1'b1;
                flush_cur_reg   <= det_head;
              end
            end
            if (det_sent && det_pend) begin
              join_tail_reg <= sent_tail_reg[det_s];
              join_head_reg <= pend_head_reg[det_s];
              op_reg <= OP_FLUSH_JOIN;
            end
          end else if (dma_append) begin
            pend_tail_reg[dma_session] <= dma_done_first;
            if (!pend_valid_reg[dma_session]) begin
              pend_head_reg[dma_session]     <= dma_done_first;
              pend_head_len_reg[dma_session] <= dma_done_len;
            end
          end else if (do_flush) begin
            op_reg <= OP_FLUSH_READ;
          end else if (do_release) begin
            release_due_reg[rel_s] <= 1'b0;
            if (sent_head_reg[rel_s] == sent_tail_reg[rel_s]) begin
              sent_valid_reg[rel_s] <= 1'b0;
            end else begin
              popping_reg[rel_s] <= 1'b1;
              op_session_reg <= rel_s;
              op_reg <= OP_SENT_LINK;
            end
          end
        end
      endcase

      // An update on the edge of the reset still belongs to the old connection.
      if (eng_reset_stb) begin
        una_known_reg[reset_session] <= 1'b0;
      end
    end
  end

endmodule
