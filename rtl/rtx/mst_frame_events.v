// End of a frame at the patch point: its transmit event, the sequence hold and blocked events.
module mst_frame_events (
    input wire clk,
    input wire rst,

    // PATCH POINT
    input wire        pt_valid,
    input wire        pt_last,
    input wire        pt_abort,
    input wire [15:0] pt_payload_sum,

    // START
    input wire        ord_start,
    input wire [ 8:0] ord_start_len,
    input wire [15:0] ord_start_psum,
    input wire [31:0] sqa_snd_nxt,
    input wire        start_any,
    input wire [ 5:0] start_session,
    input wire        start_arp,
    input wire        start_rsp,

    // PREPARED FRAME
    input  wire        prep_ready,
    input  wire [ 1:0] prep_class,
    input  wire [ 5:0] prep_session,
    input  wire [ 2:0] prep_ctrl,
    input  wire [31:0] prep_seq,
    input  wire [10:0] prep_len,
    input  wire [15:0] prep_psum,
    output wire        bld_prep_ready,
    output wire        bld_free,

    // RUNNING FRAME
    input wire        run_active,
    input wire        run_order,
    input wire [ 1:0] run_class,
    input wire [ 5:0] run_session,
    input wire [ 2:0] run_ctrl,
    input wire        run_arp,
    input wire        run_rsp,
    input wire [10:0] run_len,
    input wire [15:0] run_psum,
    input wire [ 7:0] run_flags,
    input wire [31:0] run_seq,
    input wire [31:0] run_ack,
    input wire [15:0] run_wnd,
    input wire [31:0] run_txe_tsval,
    input wire        loading,
    input wire        is_last,

    // DRAINING FRAME
    output wire drain_valid,
    output wire start_abort,

    // BLOCKED EVENTS
    input  wire       sch_blk_valid,
    input  wire [5:0] sch_blk_session,
    output wire       bld_blk_ready,

    // TRANSMIT EVENTS
    output reg        bld_txe_valid,
    output reg [ 5:0] bld_txe_session,
    output reg [ 2:0] bld_txe_kind,
    output reg [ 2:0] bld_txe_ctrl,
    output reg [ 7:0] bld_txe_flags,
    output reg [31:0] bld_txe_seq,
    output reg [10:0] bld_txe_len,
    output reg [31:0] bld_txe_ack,
    output reg [15:0] bld_txe_wnd,
    output reg [31:0] bld_txe_tsval,
    output reg        bld_txe_good,
    output reg [15:0] bld_txe_psum
);

  `include "mst_defs.vh"

  // DRAINING FRAME
  // The last word has left the builder and the frame waits for its end at the patch point.
  reg drain_valid_reg;
  reg drain_wait_reg;  // order frame past its last word, waiting for the decision cycle
  reg drain_order_reg;
  reg drain_rsp_reg;  // reset reply, reported to no session
  reg [5:0] drain_session_reg;
  reg [2:0] drain_kind_reg;
  reg [2:0] drain_ctrl_reg;
  reg [7:0] drain_flags_reg;
  reg [31:0] drain_seq_reg;
  reg [10:0] drain_len_reg;
  reg [31:0] drain_ack_reg;
  reg [15:0] drain_wnd_reg;
  reg [31:0] drain_tsval_reg;
  reg [15:0] drain_psum_reg;

  assign drain_valid = drain_valid_reg;

  // An order is decided in the cycle after its last word, where the patcher can still abort it.
  wire drain_last = drain_valid_reg && !drain_wait_reg && pt_valid && pt_last && !pt_abort;
  wire drain_end = drain_valid_reg && (pt_abort || drain_wait_reg || drain_last && !drain_order_reg);
  wire run_abort = !drain_valid_reg && run_active && pt_abort;
  assign start_abort = start_any && pt_abort;
  wire [2:0] start_kind = ord_start ? MST_TXE_ORDER : (prep_class == MST_CLASS_HOST ? MST_TXE_HOST :
      (prep_class == MST_CLASS_RETX ? MST_TXE_RETX : MST_TXE_CTRL));
  wire [2:0] run_kind = run_order ? MST_TXE_ORDER : (run_class == MST_CLASS_HOST ?
      MST_TXE_HOST : (run_class == MST_CLASS_RETX ? MST_TXE_RETX : MST_TXE_CTRL));

  // SEQUENCE HOLD
  // SND.NXT moves one edge after the event of an order or host frame, so a frame that reads the
  // SND.NXT of the same session waits out the frame and two more cycles. Host frames hold every
  // start, because order control cannot see them.
  reg [1:0] seq_hold_count_reg;
  reg [5:0] seq_hold_session_reg;
  reg seq_hold_host_reg;
  wire run_advances = run_active && (run_kind == MST_TXE_ORDER || run_kind == MST_TXE_HOST);
  wire drain_advances = drain_valid_reg &&
      (drain_kind_reg == MST_TXE_ORDER || drain_kind_reg == MST_TXE_HOST);
  wire hold_active = seq_hold_count_reg != 2'd0;
  wire host_in_flight = run_active && run_kind == MST_TXE_HOST ||
      drain_valid_reg && drain_kind_reg == MST_TXE_HOST || hold_active && seq_hold_host_reg;
  wire prep_tcp = !(prep_class == MST_CLASS_CTRL && prep_ctrl == MST_CTRL_ARP[2:0]);
  wire prep_conflict = prep_tcp && (run_advances && run_session == prep_session ||
      drain_advances && drain_session_reg == prep_session ||
      hold_active && seq_hold_session_reg == prep_session);

  assign bld_prep_ready = prep_ready && !prep_conflict;

  // The first word of the next frame goes out in its start cycle, so the previous frame must
  // have left and ended.
  assign bld_free = !host_in_flight && !run_active && !drain_valid_reg;

  // BLOCKED EVENT HOLD
  reg blocked_hold_reg;
  reg [5:0] blocked_session_reg;

  assign bld_blk_ready = !blocked_hold_reg;

  // REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      drain_valid_reg      <= 1'b0;
      seq_hold_count_reg   <= 2'd0;
      seq_hold_session_reg <= 6'd0;
      seq_hold_host_reg    <= 1'b0;
      blocked_hold_reg     <= 1'b0;
      blocked_session_reg  <= 6'd0;
      drain_wait_reg       <= 1'b0;
      bld_txe_valid        <= 1'b0;
      bld_txe_session      <= 6'd0;
      bld_txe_kind         <= MST_TXE_CTRL;
      bld_txe_ctrl         <= 3'd0;
      bld_txe_flags        <= 8'd0;
      bld_txe_seq          <= 32'd0;
      bld_txe_len          <= 11'd0;
      bld_txe_ack          <= 32'd0;
      bld_txe_wnd          <= 16'd0;
      bld_txe_tsval        <= 32'd0;
      bld_txe_good         <= 1'b0;
      bld_txe_psum         <= 16'd0;
    end else begin
      // drain record
      if (loading && is_last) begin
        drain_valid_reg <= 1'b1;
      end else if (drain_end) begin
        drain_valid_reg <= 1'b0;
      end
      drain_wait_reg <= drain_last && drain_order_reg;

      // sequence hold
      if (drain_end && drain_advances) begin
        seq_hold_count_reg   <= 2'd2;
        seq_hold_session_reg <= drain_session_reg;
        seq_hold_host_reg    <= drain_kind_reg == MST_TXE_HOST;
      end else if (run_abort && run_advances) begin
        seq_hold_count_reg   <= 2'd2;
        seq_hold_session_reg <= run_session;
        seq_hold_host_reg    <= run_kind == MST_TXE_HOST;
      end else if (start_abort) begin
        seq_hold_count_reg   <= 2'd2;
        seq_hold_session_reg <= start_session;
        seq_hold_host_reg    <= start_kind == MST_TXE_HOST;
      end else if (hold_active) begin
        seq_hold_count_reg <= seq_hold_count_reg - 2'd1;
      end

      // transmit events
      bld_txe_valid <= 1'b0;
      if (sch_blk_valid) begin
        blocked_hold_reg    <= 1'b1;
        blocked_session_reg <= sch_blk_session;
      end
      if (drain_end) begin
        bld_txe_valid   <= !drain_rsp_reg;
        bld_txe_session <= drain_session_reg;
        bld_txe_kind    <= drain_kind_reg;
        bld_txe_ctrl    <= drain_ctrl_reg;
        bld_txe_flags   <= drain_flags_reg;
        bld_txe_seq     <= drain_seq_reg;
        bld_txe_len     <= drain_len_reg;
        bld_txe_ack     <= drain_ack_reg;
        bld_txe_wnd     <= drain_wnd_reg;
        bld_txe_tsval   <= drain_tsval_reg;
        bld_txe_good    <= !pt_abort;
        bld_txe_psum    <= drain_order_reg && !drain_wait_reg ? pt_payload_sum : drain_psum_reg;
      end else if (run_abort) begin
        bld_txe_valid   <= !run_rsp;
        bld_txe_session <= run_session;
        bld_txe_kind    <= run_kind;
        bld_txe_ctrl    <= run_ctrl;
        bld_txe_flags   <= run_flags;
        bld_txe_seq     <= run_seq;
        bld_txe_len     <= run_len;
        bld_txe_ack     <= run_ack;
        bld_txe_wnd     <= run_wnd;
        bld_txe_tsval   <= run_txe_tsval;
        bld_txe_good    <= 1'b0;
        bld_txe_psum    <= run_psum;
      end else if (start_abort) begin
        // A frame aborted on its first word reports before any header field is known.
        bld_txe_valid   <= !start_rsp;
        bld_txe_session <= start_session;
        bld_txe_kind    <= start_kind;
        bld_txe_ctrl    <= start_arp ? MST_CTRL_ARP[2:0] : prep_ctrl;
        bld_txe_flags   <= 8'd0;
        bld_txe_seq     <= ord_start ? sqa_snd_nxt : prep_seq;
        bld_txe_len     <= ord_start ? {2'd0, ord_start_len} : prep_len;
        bld_txe_ack     <= 32'd0;
        bld_txe_wnd     <= 16'd0;
        bld_txe_tsval   <= 32'd0;
        bld_txe_good    <= 1'b0;
        bld_txe_psum    <= ord_start ? ord_start_psum : prep_psum;
      end else if (blocked_hold_reg) begin
        blocked_hold_reg <= 1'b0;
        bld_txe_valid    <= 1'b1;
        bld_txe_session  <= blocked_session_reg;
        bld_txe_kind     <= MST_TXE_BLOCKED;
        bld_txe_ctrl     <= 3'd0;
        bld_txe_flags    <= 8'd0;
        bld_txe_seq      <= 32'd0;
        bld_txe_len      <= 11'd0;
        bld_txe_ack      <= 32'd0;
        bld_txe_wnd      <= 16'd0;
        bld_txe_tsval    <= 32'd0;
        bld_txe_good     <= 1'b1;
        bld_txe_psum     <= 16'd0;
      end
    end
  end

  // DRAIN RECORD
  always @(posedge clk) begin
    if (drain_last && drain_order_reg) begin
      drain_psum_reg <= pt_payload_sum;
    end

    if (loading && is_last) begin
      drain_order_reg   <= run_order;
      drain_rsp_reg     <= run_rsp;
      drain_session_reg <= run_session;
      drain_kind_reg    <= run_kind;
      drain_ctrl_reg    <= run_arp ? MST_CTRL_ARP[2:0] : run_ctrl;
      drain_flags_reg   <= run_flags;
      drain_seq_reg     <= run_seq;
      drain_len_reg     <= run_len;
      drain_ack_reg     <= run_ack;
      drain_wnd_reg     <= run_wnd;
      drain_tsval_reg   <= run_txe_tsval;
      drain_psum_reg    <= run_psum;
    end
  end

endmodule

