// Start candidate among the open order slots and its window check.
module mst_order_pick (
    // SLOTS
    input wire [ 3:0] slot_open,
    input wire [ 3:0] slot_live,
    input wire [23:0] session,    // slot i in bits 6i+5:6i
    input wire [35:0] len,        // slot i in bits 9i+8:9i
    input wire [15:0] older,      // bit j*4+i: slot j was armed before slot i
    input wire [ 3:0] spec,
    input wire [ 3:0] committed,
    input wire [ 3:0] wnd_wait,
    input wire [ 3:0] skip,

    // SESSION STATE
    input wire [63:0] eng_data_ok,
    input wire        eng_reset_stb,
    input wire [ 5:0] eng_reset_session,

    // PATCHER RANGE CHECKS
    input wire [3:0] pt_rc_busy,
    input wire [3:0] pt_rc_fail,

    // USABLE WINDOW
    output reg  [ 5:0] ord_uw_session,
    input  wire [16:0] sqa_uw_bytes,

    // CANDIDATE
    output reg  [3:0] eligible,
    output reg        candidate_any,
    output reg  [1:0] candidate_tag,
    output wire       window_ok
);

  `include "mst_defs.vh"

  localparam integer SLOTS = MST_SLOTS;

  // ELIGIBLE SLOTS
  // Only the oldest live slot of a session can start.
  reg [SLOTS-1:0] head;
  integer i;
  integer j;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      head[i] = 1'b1;
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (j != i && slot_live[j] &&
            session[j*MST_SESSION_W+:MST_SESSION_W] == session[i*MST_SESSION_W+:MST_SESSION_W] &&
            older[j*SLOTS+i]) begin
          head[i] = 1'b0;
        end
      end
      // A commit start waits for the range check of a field on the commit beat, while a
      // speculative start does not, because its frame can still be aborted on the wire.
      eligible[i] = slot_open[i] && head[i] &&
          eng_data_ok[session[i*MST_SESSION_W+:MST_SESSION_W]] &&
          ((spec[i] && !wnd_wait[i]) || (committed[i] && !pt_rc_busy[i])) && !pt_rc_fail[i] &&
          !(eng_reset_stb && eng_reset_session == session[i*MST_SESSION_W+:MST_SESSION_W]);
    end
  end

  // OLDEST IN THE POOL, FOR EVERY ELIGIBLE SET
  // The session reset strobe and the patcher's range checks reach eligibility late, so the
  // oldest slot is found from registers for each of the 16 eligible sets and the set selects.
  // A slot passed over for lack of window is left out while another eligible slot is untried.
  localparam integer SETS = 1 << SLOTS;

  reg [SLOTS-1:0] set_slots;
  reg [SLOTS-1:0] pool;
  reg [SLOTS-1:0] candidate;
  reg [SETS-1:0] set_any;
  reg [SETS*2-1:0] set_tag;
  reg [SETS*MST_SESSION_W-1:0] set_session;
  integer set;
  always @(*) begin
    for (set = 0; set < SETS; set = set + 1) begin
      set_slots = set[SLOTS-1:0];
      pool = ((set_slots & ~skip) != {SLOTS{1'b0}}) ? (set_slots & ~skip) : set_slots;
      set_any[set] = 1'b0;
      set_tag[set*2+:2] = 2'd0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        candidate[i] = pool[i];
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (j != i && pool[j] && older[j*SLOTS+i]) candidate[i] = 1'b0;
        end
        if (candidate[i]) begin
          set_any[set] = 1'b1;
          set_tag[set*2+:2] = i[1:0];
        end
      end
      set_session[set*MST_SESSION_W+:MST_SESSION_W] =
          session[set_tag[set*2+:2]*MST_SESSION_W+:MST_SESSION_W];
    end

    candidate_any  = set_any[eligible];
    candidate_tag  = set_tag[eligible*2+:2];
    ord_uw_session = set_session[eligible*MST_SESSION_W+:MST_SESSION_W];
  end

  // WINDOW
  wire [MST_PLEN_W-1:0] candidate_len = len[candidate_tag*MST_PLEN_W+:MST_PLEN_W];

  assign window_ok = sqa_uw_bytes >= {8'd0, candidate_len};

endmodule
