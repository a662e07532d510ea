// Per-session SND.NXT and usable send window.
module mst_seq_acct #(
    parameter integer SESSIONS  = 64,
    parameter integer SEQ_WIDTH = 32,
    parameter integer SESSION_W = $clog2(SESSIONS)
) (
    input wire clk,
    input wire rst,

    // ENGINE UPDATES
    input wire                 eng_una_valid,
    input wire [SESSION_W-1:0] eng_una_session,
    input wire [SEQ_WIDTH-1:0] eng_una,
    input wire [SEQ_WIDTH-1:0] eng_wnd,

    input wire                 eng_snd_init_valid,  // with eng_una_valid, for eng_una_session
    input wire [SEQ_WIDTH-1:0] eng_snd_init,

    input wire                 eng_snd_bump_valid,
    input wire [SESSION_W-1:0] eng_snd_bump_session,

    input wire                 eng_reset_stb,
    input wire [SESSION_W-1:0] eng_reset_session,

    // TRANSMIT EVENTS
    input wire                 bld_txe_valid,
    input wire [SESSION_W-1:0] bld_txe_session,
    input wire [          2:0] bld_txe_kind,
    input wire [         10:0] bld_txe_len,
    input wire                 bld_txe_good,

    // READ PORTS
    input  wire [SESSION_W-1:0] ord_uw_session,
    output wire [         16:0] sqa_uw_bytes,
    output wire                 sqa_uw_idle,
    input  wire [SESSION_W-1:0] sch_uw_session,
    output wire [         16:0] sqa_uw_bytes_sch,
    output wire                 sqa_uw_idle_sch,
    input  wire [SESSION_W-1:0] bld_sqa_session,
    output wire [SEQ_WIDTH-1:0] sqa_snd_nxt,
    input  wire [SESSION_W-1:0] eng_sqa_session,
    output wire [SEQ_WIDTH-1:0] sqa_eng_snd_nxt
);

  `include "mst_defs.vh"

  localparam integer UW_W = 17;
  localparam integer LEN_W = 11;
  localparam integer WIDE_W = (SEQ_WIDTH > LEN_W + 1) ? SEQ_WIDTH : LEN_W + 1;
  localparam [SEQ_WIDTH-1:0] SEQ_ZERO = {SEQ_WIDTH{1'b0}};
  localparam [SEQ_WIDTH-1:0] SEQ_ONE = {{(SEQ_WIDTH - 1) {1'b0}}, 1'b1};

  // STATE
  reg [SEQ_WIDTH-1:0] snd_nxt_reg[0:SESSIONS-1];
  reg [SEQ_WIDTH-1:0] snd_una_reg[0:SESSIONS-1];
  reg [SEQ_WIDTH-1:0] usable_reg[0:SESSIONS-1];  // exact, saturated at zero

  // LENGTH IN SEQUENCE SPACE
  // Lengths are taken modulo the sequence space, which only matters for reduced widths.
  reg [WIDE_W-1:0] len_wide;
  /* verilator lint_off UNUSEDSIGNAL */  // upper bits fall outside a reduced sequence space
  reg [WIDE_W-1:0] len_plus_one_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SEQ_WIDTH-1:0] txe_len = len_wide[SEQ_WIDTH-1:0];
  wire [SEQ_WIDTH-1:0] txe_len_plus_one = len_plus_one_wide[SEQ_WIDTH-1:0];

  always @(*) begin
    len_wide = {WIDE_W{1'b0}};
    len_wide[LEN_W-1:0] = bld_txe_len;
    len_plus_one_wide = len_wide + 1'b1;
  end

  // EVENT DECODE
  wire txe_new_data = bld_txe_valid && bld_txe_good &&
      (bld_txe_kind == MST_TXE_ORDER || bld_txe_kind == MST_TXE_HOST);
  wire txe_bump_same = eng_snd_bump_valid && eng_snd_bump_session == bld_txe_session;

  // TRANSMIT SESSION
  wire [SEQ_WIDTH-1:0] txe_advance = txe_bump_same ? txe_len_plus_one : txe_len;
  wire [SEQ_WIDTH-1:0] txe_nxt = snd_nxt_reg[bld_txe_session] + txe_advance;
  wire [SEQ_WIDTH-1:0] txe_usable_old = usable_reg[bld_txe_session];
  wire [SEQ_WIDTH-1:0] txe_usable = (txe_usable_old < txe_advance) ? SEQ_ZERO
      : txe_usable_old - txe_advance;

  // BUMPED SESSION (SYN and FIN)
  wire [SEQ_WIDTH-1:0] bump_nxt = snd_nxt_reg[eng_snd_bump_session] + SEQ_ONE;
  wire [SEQ_WIDTH-1:0] bump_usable_old = usable_reg[eng_snd_bump_session];
  wire [SEQ_WIDTH-1:0] bump_usable = (bump_usable_old == SEQ_ZERO) ? SEQ_ZERO
      : bump_usable_old - SEQ_ONE;

  // ACKNOWLEDGED SESSION
  // The session of an engine update can take a transmit event or a bump on the same
  // edge, so its window is computed against the advanced SND.NXT.
  wire ack_txe_hit = txe_new_data && bld_txe_session == eng_una_session;
  wire ack_bump_hit = eng_snd_bump_valid && eng_snd_bump_session == eng_una_session;
  wire [SEQ_WIDTH-1:0] ack_nxt = snd_nxt_reg[eng_una_session];
  wire [SEQ_WIDTH-1:0] ack_una = snd_una_reg[eng_una_session];
  wire [SEQ_WIDTH-1:0] ack_advance = ack_txe_hit ? txe_advance
      : (ack_bump_hit ? SEQ_ONE : SEQ_ZERO);

  // An update whose SND.UNA lies outside [SND.UNA, SND.NXT] is dropped whole.
  wire [SEQ_WIDTH-1:0] ack_step = eng_una - ack_una;
  wire [SEQ_WIDTH-1:0] ack_flight = ack_nxt - ack_una;
  wire ack_accept = ack_step <= ack_flight;

  // An open takes SND.NXT from the engine and SND.UNA and the window unchecked.
  wire [SEQ_WIDTH-1:0] ack_base = eng_snd_init_valid ? eng_snd_init : ack_nxt;
  wire [SEQ_WIDTH-1:0] ack_base_advance = eng_snd_init_valid ? SEQ_ZERO : ack_advance;
  wire [SEQ_WIDTH-1:0] ack_room = eng_una + eng_wnd - ack_base - ack_base_advance;
  wire [SEQ_WIDTH-1:0] ack_usable = ack_room[SEQ_WIDTH-1] ? SEQ_ZERO : ack_room;

  // PER-SESSION REGISTERS
  genvar s;
  generate
    for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
      localparam [SESSION_W-1:0] INDEX = s;
      wire init_hit = eng_snd_init_valid && eng_una_session == INDEX;
      wire txe_hit = txe_new_data && bld_txe_session == INDEX;
      wire bump_hit = eng_snd_bump_valid && eng_snd_bump_session == INDEX;
      wire ack_hit = eng_una_valid && ack_accept && eng_una_session == INDEX;
      wire reset_hit = eng_reset_stb && eng_reset_session == INDEX;

      always @(posedge clk) begin
        if (rst) begin
          snd_nxt_reg[s] <= SEQ_ZERO;
          snd_una_reg[s] <= SEQ_ZERO;
          usable_reg[s]  <= SEQ_ZERO;
        end else if (init_hit) begin
          snd_nxt_reg[s] <= eng_snd_init;
          snd_una_reg[s] <= eng_una_valid ? eng_una : eng_snd_init;
          usable_reg[s]  <= eng_una_valid ? ack_usable : SEQ_ZERO;
        end else begin
          if (txe_hit) begin
            snd_nxt_reg[s] <= txe_nxt;
          end else if (bump_hit) begin
            snd_nxt_reg[s] <= bump_nxt;
          end

          // A reset session has nothing in flight and no window until it opens again.
          if (reset_hit) begin
            snd_una_reg[s] <= txe_hit ? txe_nxt : (bump_hit ? bump_nxt : snd_nxt_reg[s]);
            usable_reg[s]  <= SEQ_ZERO;
          end else if (ack_hit) begin
            snd_una_reg[s] <= eng_una;
            usable_reg[s]  <= ack_usable;
          end else if (txe_hit) begin
            usable_reg[s] <= txe_usable;
          end else if (bump_hit) begin
            usable_reg[s] <= bump_usable;
          end
        end
      end
    end
  endgenerate

  // READ PORTS
  function [UW_W-1:0] clip_usable;
    input [SEQ_WIDTH-1:0] value;
    reg [WIDE_W+UW_W-1:0] wide;
    begin
      wide = {(WIDE_W + UW_W) {1'b0}};
      wide[SEQ_WIDTH-1:0] = value;
      if ((wide >> UW_W) != 0) begin
        clip_usable = {UW_W{1'b1}};
      end else begin
        clip_usable = wide[UW_W-1:0];
      end
    end
  endfunction

  // The window reads are formed for every session from the registers alone, because the
  // sessions of order control and the scheduler arrive late and may only drive the select.
  wire [SESSIONS-1:0] session_idle;
  wire [    UW_W-1:0] session_uw_bytes[0:SESSIONS-1];

  generate
    for (s = 0; s < SESSIONS; s = s + 1) begin : g_window
      assign session_idle[s]     = snd_nxt_reg[s] == snd_una_reg[s];
      assign session_uw_bytes[s] = clip_usable(usable_reg[s]);
    end
  endgenerate

  assign sqa_uw_bytes     = session_uw_bytes[ord_uw_session];
  assign sqa_uw_bytes_sch = session_uw_bytes[sch_uw_session];
  assign sqa_uw_idle      = session_idle[ord_uw_session];
  assign sqa_uw_idle_sch  = session_idle[sch_uw_session];
  assign sqa_snd_nxt      = snd_nxt_reg[bld_sqa_session];
  assign sqa_eng_snd_nxt  = snd_nxt_reg[eng_sqa_session];

endmodule
