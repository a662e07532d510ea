// Segment lookup of the retransmit store and the pins that hold a segment for its frame.
module mst_rtx_lookup #(
    parameter integer SESSIONS = 64,
    parameter integer BLOCK_W = 11,
    parameter integer INFO_W = 39,
    parameter integer SESSION_W = $clog2(SESSIONS)
) (
    input wire clk,
    input wire rst,

    // SEGMENT LOOKUP
    input  wire        bld_seg_req,
    input  wire [ 5:0] bld_seg_session,
    input  wire        bld_seg_kind,
    output wire        seg_ack,
    output reg         rtb_seg_found,
    output reg  [31:0] rtb_seg_seq,
    output reg  [10:0] rtb_seg_len,
    output reg  [15:0] rtb_seg_psum,
    output reg  [ 7:0] rtb_seg_flags,
    output reg  [10:0] rtb_seg_handle,
    input  wire        bld_seg_start,
    input  wire        bld_seg_cancel,

    // PAYLOAD STREAM
    input wire               bld_pay_start,
    input wire [BLOCK_W-1:0] bld_pay_handle,
    input wire               pay_valid,
    input wire               pay_last,

    // EVENTS AND RESETS
    input wire       bld_txe_valid,
    input wire [2:0] bld_txe_kind,
    input wire       eng_reset_stb,
    input wire [5:0] eng_reset_session,

    // LIST STATE
    input  wire                 do_host,
    input  wire [SESSION_W-1:0] host_session,
    input  wire [ SESSIONS-1:0] sent_valid,
    input  wire [ SESSIONS-1:0] pend_valid,
    input  wire [ SESSIONS-1:0] pend_loading,
    input  wire [ SESSIONS-1:0] popping,
    input  wire [ SESSIONS-1:0] flush_req,
    output wire                 look_valid,
    output wire [SESSION_W-1:0] look_session,
    output wire                 look_kind,
    input  wire [  BLOCK_W-1:0] look_sent_head,
    input  wire [  BLOCK_W-1:0] look_pend_head,

    // SEGMENT TABLES
    output reg                look_rd_en,
    output reg  [BLOCK_W-1:0] look_rd_addr,
    input  wire [       31:0] look_seq,
    /* verilator lint_off UNUSEDSIGNAL */  // a lookup returns no block count
    input  wire [ INFO_W-1:0] look_info,
    /* verilator lint_on UNUSEDSIGNAL */

    // PINS
    output wire                 prep_pin_valid,
    output wire [  BLOCK_W-1:0] prep_pin_block,
    output wire [SESSION_W-1:0] prep_pin_session,
    output wire                 prep_pin_retx,
    output wire                 send_pin_valid,
    output wire [  BLOCK_W-1:0] send_pin_block,
    output wire [SESSION_W-1:0] send_pin_session,
    output wire                 send_pin_retx,
    output wire                 stream_valid,
    output wire [  BLOCK_W-1:0] stream_block,
    output wire [SESSION_W-1:0] stream_session,
    output wire                 stream_retx
);

  `include "mst_defs.vh"

  localparam [SESSION_W-1:0] SESSION_ZERO = {SESSION_W{1'b0}};

  // PINS
  // The frame prepared from a lookup and the frame being sent each hold the segment they took.
  reg                  prep_pin_valid_reg;
  reg  [  BLOCK_W-1:0] prep_pin_block_reg;
  reg  [SESSION_W-1:0] prep_pin_session_reg;
  reg                  prep_pin_retx_reg;  // the segment is its session's sent head
  reg                  send_pin_valid_reg;
  reg  [  BLOCK_W-1:0] send_pin_block_reg;
  reg  [SESSION_W-1:0] send_pin_session_reg;
  reg                  send_pin_retx_reg;
  reg                  stream_valid_reg;
  reg  [  BLOCK_W-1:0] stream_block_reg;
  reg  [SESSION_W-1:0] stream_session_reg;
  reg                  stream_retx_reg;
  wire                 stream_end = pay_valid && pay_last;

  assign prep_pin_valid   = prep_pin_valid_reg;
  assign prep_pin_block   = prep_pin_block_reg;
  assign prep_pin_session = prep_pin_session_reg;
  assign prep_pin_retx    = prep_pin_retx_reg;
  assign send_pin_valid   = send_pin_valid_reg;
  assign send_pin_block   = send_pin_block_reg;
  assign send_pin_session = send_pin_session_reg;
  assign send_pin_retx    = send_pin_retx_reg;
  assign stream_valid     = stream_valid_reg;
  assign stream_block     = stream_block_reg;
  assign stream_session   = stream_session_reg;
  assign stream_retx      = stream_retx_reg;

  // SEGMENT LOOKUP
  // A request waits while its list head is changing, at most three cycles.
  reg look_valid_reg;
  reg look_pick;
  reg [SESSION_W-1:0] look_session_reg;
  reg look_kind_reg;
  reg look_read_reg;
  reg look_data_reg;
  reg look_found_reg;
  reg [BLOCK_W-1:0] look_block_reg;
  reg seg_ack_reg;

  assign look_valid   = look_valid_reg;
  assign look_session = look_session_reg;
  assign look_kind    = look_kind_reg;
  assign seg_ack      = seg_ack_reg;

  wire [SESSION_W-1:0] reset_session = eng_reset_session[SESSION_W-1:0];
  wire [SESSION_W-1:0] look_s = look_session_reg;
  wire look_busy = look_kind_reg ? popping[look_s]
      : pend_loading[look_s] || (do_host && host_session == look_s);

  wire look_found_now = !flush_req[look_s] &&
      (look_kind_reg ? sent_valid[look_s] : pend_valid[look_s]);

  // A reset of the session while its lookup is in flight turns the answer into not found, so
  // no frame of the old connection is prepared from lists that the reset has already taken.
  reg look_stale_reg;
  wire look_reset_now = eng_reset_stb && reset_session == look_s;
  wire look_stale = look_stale_reg || look_reset_now;

  always @(*) begin
    look_pick = look_valid_reg && !look_busy;
  end

  always @(posedge clk) begin
    if (rst) begin
      look_valid_reg       <= 1'b0;
      look_read_reg        <= 1'b0;
      look_data_reg        <= 1'b0;
      look_found_reg       <= 1'b0;
      look_block_reg       <= {BLOCK_W{1'b0}};
      look_session_reg     <= SESSION_ZERO;
      look_kind_reg        <= 1'b0;
      look_stale_reg       <= 1'b0;
      prep_pin_valid_reg   <= 1'b0;
      prep_pin_block_reg   <= {BLOCK_W{1'b0}};
      prep_pin_session_reg <= SESSION_ZERO;
      prep_pin_retx_reg    <= 1'b0;
      send_pin_valid_reg   <= 1'b0;
      send_pin_block_reg   <= {BLOCK_W{1'b0}};
      send_pin_session_reg <= SESSION_ZERO;
      send_pin_retx_reg    <= 1'b0;
      stream_valid_reg     <= 1'b0;
      stream_block_reg     <= {BLOCK_W{1'b0}};
      stream_session_reg   <= SESSION_ZERO;
      stream_retx_reg      <= 1'b0;
      seg_ack_reg          <= 1'b0;
      rtb_seg_found        <= 1'b0;
      rtb_seg_seq          <= 32'd0;
      rtb_seg_len          <= 11'd0;
      rtb_seg_psum         <= 16'd0;
      rtb_seg_flags        <= 8'd0;
      rtb_seg_handle       <= 11'd0;
    end else begin
      if (bld_seg_req) begin
        look_valid_reg   <= 1'b1;
        look_session_reg <= bld_seg_session[SESSION_W-1:0];
        look_kind_reg    <= bld_seg_kind;
      end else if (look_pick) begin
        look_valid_reg <= 1'b0;
      end

      if (bld_seg_req) begin
        look_stale_reg <= eng_reset_stb && reset_session == bld_seg_session[SESSION_W-1:0];
      end else if (look_reset_now && (look_valid_reg || look_read_reg || look_data_reg)) begin
        look_stale_reg <= 1'b1;
      end

      // pick the head; the table read is a cycle later so that writes of this cycle land
      look_read_reg <= look_pick;
      if (look_pick) begin
        look_found_reg <= look_found_now;
        look_block_reg <= look_kind_reg ? look_sent_head : look_pend_head;
      end
      look_data_reg <= look_read_reg;

      // prepared frame pin, from the lookup to the start or cancel of its frame
      if (look_pick && look_found_now) begin
        prep_pin_valid_reg   <= 1'b1;
        prep_pin_block_reg   <= look_kind_reg ? look_sent_head : look_pend_head;
        prep_pin_session_reg <= look_s;
        prep_pin_retx_reg    <= look_kind_reg;
      end else if (bld_seg_start || bld_seg_cancel || look_data_reg && look_stale) begin
        prep_pin_valid_reg <= 1'b0;
      end

      // A frame that starts on the edge of the previous frame's event takes over the pin.
      if (bld_seg_start) begin
        send_pin_valid_reg   <= prep_pin_valid_reg;
        send_pin_block_reg   <= prep_pin_block_reg;
        send_pin_session_reg <= prep_pin_session_reg;
        send_pin_retx_reg    <= prep_pin_retx_reg;
      end else if (bld_txe_valid && (bld_txe_kind == MST_TXE_HOST || bld_txe_kind == MST_TXE_RETX))
      begin
        send_pin_valid_reg <= 1'b0;
      end

      // segment being streamed
      if (bld_pay_start) begin
        stream_valid_reg   <= 1'b1;
        stream_block_reg   <= bld_pay_handle;
        stream_session_reg <= send_pin_session_reg;
        stream_retx_reg    <= send_pin_retx_reg;
      end else if (stream_end) begin
        stream_valid_reg <= 1'b0;
      end

      seg_ack_reg <= look_data_reg;
      if (look_data_reg) begin
        rtb_seg_found  <= look_found_reg && !look_stale;
        rtb_seg_seq    <= look_kind_reg ? look_seq : 32'd0;
        rtb_seg_len    <= look_info[INFO_W-1-:11];
        rtb_seg_flags  <= look_info[INFO_W-12-:8];
        rtb_seg_psum   <= look_info[INFO_W-20-:16];
        rtb_seg_handle <= {{(11 - BLOCK_W) {1'b0}}, look_block_reg};
      end
    end
  end

  always @(*) begin
    look_rd_en   = look_read_reg;
    look_rd_addr = look_block_reg;
  end

endmodule
