// Transmit events that wait for the list sequencer of the retransmit store.
module mst_rtx_events #(
    parameter integer SESSIONS  = 64,
    parameter integer SESSION_W = $clog2(SESSIONS)
) (
    input wire clk,
    input wire rst,

    // PATCH-POINT TAP
    input wire       pt_valid,
    input wire       pt_first,
    input wire       pt_abort,
    input wire       pt_copy,
    input wire [5:0] pt_session,

    // BUILDER EVENTS
    input wire        bld_txe_valid,
    input wire [ 5:0] bld_txe_session,
    input wire [ 2:0] bld_txe_kind,
    input wire [ 7:0] bld_txe_flags,
    input wire [31:0] bld_txe_seq,
    input wire        bld_txe_good,

    // SESSION RESET
    input wire       eng_reset_stb,
    input wire [5:0] eng_reset_session,

    // LIST SEQUENCER
    input  wire                 do_order,
    input  wire                 do_host,
    input  wire [ SESSIONS-1:0] pend_valid,
    input  wire [ SESSIONS-1:0] flush_req,
    output wire                 order_evt,
    output wire                 order_good,
    output wire [         31:0] order_seq,
    output wire [          7:0] order_flags,
    output wire                 order_stale,
    output wire                 host_evt,
    output wire [SESSION_W-1:0] host_session,
    output wire [         31:0] host_seq
);

  `include "mst_defs.vh"

  localparam [SESSION_W-1:0] SESSION_ZERO = {SESSION_W{1'b0}};

  // TRANSMIT EVENTS WAITING FOR THE SEQUENCER
  reg                  order_evt_reg;
  reg                  copy_seen_reg;  // the copy of the frame now ending has started
  reg                  order_good_reg;
  reg  [         31:0] order_seq_reg;
  reg  [          7:0] order_flags_reg;
  reg                  host_evt_reg;
  reg  [SESSION_W-1:0] host_session_reg;
  reg  [         31:0] host_seq_reg;

  // ORDER COPIES OF A RESET SESSION
  reg                  copy_stale_reg;  // the copy now streaming
  reg  [SESSION_W-1:0] copy_owner_reg;
  reg                  order_stale_reg;  // the copy whose event waits
  reg  [SESSION_W-1:0] order_owner_reg;

  wire [SESSION_W-1:0] reset_session = eng_reset_session[SESSION_W-1:0];

  assign order_evt    = order_evt_reg;
  assign order_good   = order_good_reg;
  assign order_seq    = order_seq_reg;
  assign order_flags  = order_flags_reg;
  assign order_stale  = order_stale_reg;
  assign host_evt     = host_evt_reg;
  assign host_session = host_session_reg;
  assign host_seq     = host_seq_reg;

  // EVENT REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      order_evt_reg    <= 1'b0;
      copy_seen_reg    <= 1'b0;
      order_good_reg   <= 1'b0;
      order_seq_reg    <= 32'd0;
      order_flags_reg  <= 8'd0;
      host_evt_reg     <= 1'b0;
      copy_stale_reg   <= 1'b0;
      copy_owner_reg   <= SESSION_ZERO;
      order_stale_reg  <= 1'b0;
      order_owner_reg  <= SESSION_ZERO;
    end else begin
      if (do_order) begin
        order_evt_reg <= 1'b0;
      end
      if (do_host) begin
        host_evt_reg <= 1'b0;
      end
      // copies of a reset session are dropped when their event is taken
      if (eng_reset_stb && reset_session == copy_owner_reg) begin
        copy_stale_reg <= 1'b1;
      end
      if (eng_reset_stb && reset_session == order_owner_reg) begin
        order_stale_reg <= 1'b1;
      end

      if (pt_valid && pt_first && pt_copy && !pt_abort) begin
        copy_seen_reg  <= 1'b1;
        copy_owner_reg <= pt_session[SESSION_W-1:0];
        copy_stale_reg <= eng_reset_stb && reset_session == pt_session[SESSION_W-1:0];
      end
      if (bld_txe_valid && bld_txe_kind == MST_TXE_ORDER) begin
        copy_seen_reg <= 1'b0;
      end

      // A frame aborted on its first word has no copy and its event is dropped. That event can
      // come while the event of the order before it still waits for its copy, and must leave
      // it untouched.
      if (bld_txe_valid && bld_txe_kind == MST_TXE_ORDER && copy_seen_reg) begin
        order_evt_reg   <= 1'b1;
        order_good_reg  <= bld_txe_good;
        order_seq_reg   <= bld_txe_seq;
        order_flags_reg <= bld_txe_flags;
        order_owner_reg <= copy_owner_reg;
        order_stale_reg <= copy_stale_reg || (eng_reset_stb && reset_session == copy_owner_reg);
      end
      // A host frame that ends after a reset of its session leaves its segment to the flush.
      if (bld_txe_valid && bld_txe_kind == MST_TXE_HOST && bld_txe_good
          && pend_valid[bld_txe_session[SESSION_W-1:0]]
          && !flush_req[bld_txe_session[SESSION_W-1:0]]
          && !(eng_reset_stb && reset_session == bld_txe_session[SESSION_W-1:0])) begin
        host_evt_reg <= 1'b1;
      end
    end
  end

  // The session and SEQ of a host event are loaded by every host frame's event, with no reset
  // and no check of the session reset. Host events are a frame apart and the sequencer takes
  // one within three cycles, so an event that waits is never overwritten.
  always @(posedge clk) begin
    if (bld_txe_valid && bld_txe_kind == MST_TXE_HOST) begin
      host_session_reg <= bld_txe_session[SESSION_W-1:0];
      host_seq_reg     <= bld_txe_seq;
    end
  end

endmodule
