// Per-session token buckets that throttle ARMs and host segments.
module mst_order_throttle #(
    parameter integer SESSIONS = 64
) (
    input wire clk,
    input wire rst,

    // CONFIGURATION
    input wire [                15:0] cfg_tick_cycles,
    input wire                        cfg_wr_valid,
    input wire [$clog2(SESSIONS)-1:0] cfg_wr_session,
    input wire [                 1:0] cfg_wr_sel,
    input wire [                15:0] cfg_wr_data,
    input wire                        open_valid,
    input wire [$clog2(SESSIONS)-1:0] open_session,

    // READ-BACK
    input  wire [$clog2(SESSIONS)-1:0] rd_session,
    output reg                         rd_en,
    output reg                         rd_host,
    output reg  [                 9:0] rd_burst,
    output reg  [                15:0] rd_period,
    output reg  [                 9:0] rd_tokens,

    // ARM CHECK
    input  wire                        chk_valid,
    input  wire [                 1:0] chk_tag,
    input  wire [$clog2(SESSIONS)-1:0] chk_session,
    output wire                        chk_throttled,
    input  wire                        chk_take,

    // ORDER ENDS
    input wire [                   3:0] slot_end,
    input wire [                   3:0] slot_end_sent,
    input wire [4*$clog2(SESSIONS)-1:0] slot_session,   // slot i in bits SW*i+SW-1:SW*i

    // HOST SEGMENTS
    input  wire [        SESSIONS-1:0] host_pending,
    input  wire [        SESSIONS-1:0] host_behind,        // queued behind the head, or loading
    output wire [        SESSIONS-1:0] host_ok,
    input  wire                        host_take,
    input  wire [$clog2(SESSIONS)-1:0] host_take_session,
    input  wire                        host_return,
    input  wire                        host_spend,
    input  wire [        SESSIONS-1:0] host_served         // prepared or sent, still pending
);

  `include "mst_defs.vh"

  localparam integer SW = $clog2(SESSIONS);
  localparam integer CW = MST_THR_COUNT_W;
  localparam integer PW = MST_THR_PERIOD_W;
  localparam integer SLOTS = MST_SLOTS;
  localparam integer LAST_INDEX = SESSIONS - 1;
  localparam [SW-1:0] LAST_SESSION = LAST_INDEX[SW-1:0];

  // CONFIGURATION REGISTERS
  reg [SESSIONS-1:0] en_reg;
  reg [SESSIONS-1:0] host_en_reg;
  reg [CW-1:0] burst_reg[0:SESSIONS-1];
  reg [PW-1:0] period_reg[0:SESSIONS-1];

  // BUCKETS
  // free_reg still holds the token of the take registered in take_reg, and hold_reg has no bit
  // for it yet, so the take reaches the per-session logic one edge later and off the ARM path.
  reg [CW-1:0] free_reg[0:SESSIONS-1];
  reg [PW-1:0] countdown_reg[0:SESSIONS-1];
  reg [SESSIONS-1:0] credit_reg;
  reg [SESSIONS-1:0] phase_reg;
  reg [SESSIONS-1:0] zero_reg;  // free_reg is 0
  reg [SESSIONS-1:0] one_reg;  // free_reg is 1
  reg [SESSIONS-1:0] over_reg;  // holds above THR_BURST after a lowering write

  // HOLDS
  // An order end reaches the buckets from end_reg on the edge after order control reports it, so
  // the start decision stays off the bucket adders. The hold stays set until then, and the slot's
  // session is read on that edge, before an ARM accepted on that edge can change it.
  reg [SLOTS-1:0] hold_reg;
  reg [SLOTS-1:0] end_reg;
  reg [SLOTS-1:0] end_sent_reg;
  reg host_hold_reg;
  reg [SW-1:0] host_session_reg;
  reg take_reg;
  reg [SW-1:0] take_session_reg;
  reg [1:0] take_tag_reg;

  // TICK AND SCAN
  reg [15:0] tick_count_reg;
  reg scan_reg;
  reg [SW-1:0] scan_session_reg;

  genvar g;

  // SLOT SESSIONS
  wire [SW-1:0] slot_sess[0:SLOTS-1];
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign slot_sess[g] = slot_session[g*SW+:SW];
    end
  endgenerate

  // ARM CHECK
  wire take_pending_chk = take_reg && take_session_reg == chk_session;
  assign chk_throttled = en_reg[chk_session] &&
      (zero_reg[chk_session] || (one_reg[chk_session] && take_pending_chk));

  wire take_now = chk_valid && chk_take && en_reg[chk_session];

  // HOLD CHANGES
  wire [SLOTS-1:0] take_slot = take_reg ? (4'b0001 << take_tag_reg) : 4'b0000;
  wire [SLOTS-1:0] slot_held = hold_reg | take_slot;
  wire [SLOTS-1:0] slot_return = end_reg & slot_held & ~end_sent_reg;
  wire [SLOTS-1:0] slot_kept = slot_held & ~end_reg;

  wire host_take_ok = en_reg[host_take_session] && host_en_reg[host_take_session];
  wire host_grab = host_take && host_take_ok;
  wire host_kept = host_hold_reg && !host_return && !host_spend;
  wire host_after = host_grab || host_kept;
  wire [SW-1:0] host_after_session = host_grab ? host_take_session : host_session_reg;

  // Slots of one session among the given slots.
  function [2:0] slot_count;
    input [SW-1:0] session;
    input [SLOTS-1:0] slots;
    input [SLOTS*SW-1:0] sessions;
    integer n;
    begin
      slot_count = 3'd0;
      for (n = 0; n < SLOTS; n = n + 1) begin
        slot_count = slot_count + {2'b00, slots[n] && sessions[n*SW+:SW] == session};
      end
    end
  endfunction

  // TICK
  wire [16:0] tick_count_inc = {1'b0, tick_count_reg} + 17'd1;
  wire tick = tick_count_inc >= {1'b0, cfg_tick_cycles};

  // REFILL OF THE VISITED SESSION
  wire [SW-1:0] visit_session = scan_session_reg;
  wire [CW-1:0] visit_free = free_reg[visit_session];
  wire [CW-1:0] visit_burst = burst_reg[visit_session];
  wire [PW-1:0] visit_countdown = countdown_reg[visit_session];
  wire [PW-1:0] visit_period = period_reg[visit_session];
  wire visit_en = scan_reg && en_reg[visit_session];
  wire visit_credit = credit_reg[visit_session];

  reg [2:0] visit_holds;
  always @(*) begin : b_visit_holds
    integer n;
    visit_holds = {2'b00, host_hold_reg && host_session_reg == visit_session};
    for (n = 0; n < SLOTS; n = n + 1) begin
      visit_holds = visit_holds + {2'b00, hold_reg[n] && slot_sess[n] == visit_session};
    end
  end

  wire [CW:0] visit_level = {1'b0, visit_free} + {{CW{1'b0}}, visit_credit} +
      {{(CW - 2) {1'b0}}, visit_holds};
  wire visit_reload = visit_countdown[PW-1:1] == {(PW - 1) {1'b0}};
  wire [PW-1:0] visit_countdown_next = visit_reload ? visit_period : visit_countdown - 1'b1;
  wire refill = visit_en && visit_reload;
  wire refill_added = refill && visit_level < {1'b0, visit_burst};
  // host_pending still shows a segment that is prepared or on the wire until the buffer takes it
  // off its list, so the scheduler's served mask takes it out of the wait. A segment behind that
  // head is never prepared, so host_behind counts without the mask.
  wire visit_host_queued = (host_pending[visit_session] && !host_served[visit_session]) ||
      host_behind[visit_session];
  wire host_waiting = en_reg[visit_session] && host_en_reg[visit_session] && visit_host_queued &&
      !visit_credit;
  wire refill_to_credit = refill_added && host_waiting && phase_reg[visit_session];
  wire refill_to_free = refill_added && !refill_to_credit;
  wire phase_toggle = refill && host_waiting;

  // CONFIGURATION WRITES
  wire wr_en = cfg_wr_valid && cfg_wr_sel == MST_THR_SEL_EN;
  wire wr_burst = cfg_wr_valid && cfg_wr_sel == MST_THR_SEL_BURST;
  wire wr_period = cfg_wr_valid && cfg_wr_sel == MST_THR_SEL_PERIOD;
  wire wr_host = cfg_wr_valid && cfg_wr_sel == MST_THR_SEL_HOST;
  wire en_load = wr_en && cfg_wr_data[0] && !en_reg[cfg_wr_session];
  wire [CW-1:0] new_burst = cfg_wr_data[CW-1:0];

  // LOADS
  // The open and the enable write may load two sessions on one edge. A load gives the level
  // THR_BURST, or the holds where they exceed it. The load is built for both states of the
  // host hold, and the late host inputs pick one.
  wire [2:0] open_slots = slot_count(open_session, slot_kept, slot_session);
  wire [2:0] wr_slots = slot_count(cfg_wr_session, slot_kept, slot_session);
  wire wr_host_hold = host_grab ? host_take_session == cfg_wr_session :
      host_kept && host_session_reg == cfg_wr_session;
  wire [CW-1:0] open_burst = burst_reg[open_session];
  wire [CW-1:0] wr_burst_old = burst_reg[cfg_wr_session];
  wire [CW-1:0] open_load[0:1];
  wire [CW-1:0] en_load_free[0:1];
  wire [1:0] open_load_zero;
  wire [1:0] open_load_one;
  wire [1:0] en_load_zero;
  wire [1:0] en_load_one;

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_load
      localparam [2:0] HOST = h;
      wire [2:0] open_kept = open_slots + HOST;
      wire [2:0] wr_kept = wr_slots + HOST;
      assign open_load[h] = (open_burst > {{(CW - 3) {1'b0}}, open_kept}) ?
          open_burst - {{(CW - 3) {1'b0}}, open_kept} : {CW{1'b0}};
      assign en_load_free[h] = (wr_burst_old > {{(CW - 3) {1'b0}}, wr_kept}) ?
          wr_burst_old - {{(CW - 3) {1'b0}}, wr_kept} : {CW{1'b0}};
      assign open_load_zero[h] = open_load[h] == {CW{1'b0}};
      assign open_load_one[h] = open_load[h] == {{(CW - 1) {1'b0}}, 1'b1};
      assign en_load_zero[h] = en_load_free[h] == {CW{1'b0}};
      assign en_load_one[h] = en_load_free[h] == {{(CW - 1) {1'b0}}, 1'b1};
    end
  endgenerate

  // PER-SESSION UPDATE
  wire [SESSIONS*CW-1:0] free_base;  // free_reg with the slot returns and the pending take
  wire [SESSIONS*CW-1:0] free_next;
  wire [SESSIONS-1:0] credit_next;
  wire [SESSIONS-1:0] phase_next;
  wire [SESSIONS-1:0] zero_next;
  wire [SESSIONS-1:0] one_next;
  wire [SESSIONS-1:0] over_next;
  wire [SESSIONS*PW-1:0] countdown_next;
  wire [SESSIONS*PW-1:0] period_next;

  // CLAMP OF A BURST WRITE
  // The clamp reads the written session's count before the host moves through a 64-way
  // multiplexer. An enable load never meets the clamp, because both are writes. Each case below
  // fixes the host return, the host take and the host hold of the session, and is built from
  // early inputs alone. The late host inputs pick a case, and chk_take then picks the result
  // with or without the ARM take of this edge.
  localparam integer CLAMP_CASES = 6;
  localparam [2*CLAMP_CASES-1:0] CLAMP_CASE_STEP = {2'd1, 2'd1, 2'd1, 2'd2, 2'd2, 2'd0};
  localparam [CLAMP_CASES-1:0] CLAMP_CASE_HOLD = 6'b011011;
  localparam [CLAMP_CASES-1:0] CLAMP_CASE_TAKE = 6'b001011;

  wire [SW-1:0] clamp_session = cfg_wr_session;
  wire clamp_visit = scan_reg && scan_session_reg == clamp_session;
  wire clamp_credit_old = credit_reg[clamp_session];
  wire clamp_open = open_valid && open_session == clamp_session;
  wire clamp_over_old = over_reg[clamp_session];
  wire clamp_refill = clamp_visit && refill_to_free;
  wire [CW-1:0] clamp_base = free_base[clamp_session*CW+:CW];
  wire [CW-1:0] clamp_base_down = clamp_base - 1'b1;
  wire [CW-1:0] clamp_base_up = clamp_base + 1'b1;
  wire [CW-1:0] clamp_base_up_two = clamp_base + {{(CW - 2) {1'b0}}, 2'd2};
  wire clamp_burst_small = wr_burst_old[CW-1:3] == {(CW - 3) {1'b0}};

  // host events of the written session
  wire clamp_host_take = host_grab && host_take_session == clamp_session;
  wire clamp_host_back = host_return && host_hold_reg && host_session_reg == clamp_session;
  wire clamp_from_free = clamp_host_take && !clamp_credit_old;
  wire clamp_step_up = clamp_host_back && !clamp_from_free;
  wire clamp_step_down = clamp_from_free && !clamp_host_back;
  wire clamp_step_none = !clamp_step_up && !clamp_step_down;

  wire [CLAMP_CASES-1:0] clamp_case;
  assign clamp_case[0] = clamp_step_down;
  assign clamp_case[1] = clamp_step_up && wr_host_hold;
  assign clamp_case[2] = clamp_step_up && !wr_host_hold;
  assign clamp_case[3] = clamp_step_none && clamp_host_take;
  assign clamp_case[4] = clamp_step_none && !clamp_host_take && wr_host_hold;
  assign clamp_case[5] = clamp_step_none && !wr_host_hold;

  wire [CW-1:0] case_free_idle[0:CLAMP_CASES-1];
  wire [CW-1:0] case_free_take[0:CLAMP_CASES-1];
  wire [CLAMP_CASES-1:0] case_zero_idle;
  wire [CLAMP_CASES-1:0] case_zero_take;
  wire [CLAMP_CASES-1:0] case_one_idle;
  wire [CLAMP_CASES-1:0] case_one_take;
  wire [CLAMP_CASES-1:0] case_credit_idle;
  wire [CLAMP_CASES-1:0] case_credit_take;

  genvar c;
  generate
    for (c = 0; c < CLAMP_CASES; c = c + 1) begin : g_clamp_case
      localparam [1:0] STEP = CLAMP_CASE_STEP[2*c+:2];
      localparam [2:0] HOST = {2'b00, CLAMP_CASE_HOLD[c]};
      localparam TAKE = CLAMP_CASE_TAKE[c];

      wire [2:0] kept = wr_slots + HOST;
      wire [CW-1:0] moved_idle = (STEP == 2'd0) ? clamp_base_down :
          (STEP == 2'd1) ? clamp_base : clamp_base_up;
      wire [CW-1:0] moved_refill = (STEP == 2'd0) ? clamp_base :
          (STEP == 2'd1) ? clamp_base_up : clamp_base_up_two;
      wire [CW-1:0] moved = moved_idle ^ ({CW{clamp_refill}} & (moved_idle ^ moved_refill));
      wire [2:0] room = (clamp_burst_small && wr_burst_old[2:0] > kept) ?
          wr_burst_old[2:0] - kept : 3'd0;
      wire room_short = clamp_burst_small && moved < {{(CW - 3) {1'b0}}, room};
      wire [CW-1:0] over_free = (!clamp_burst_small || room_short) ? moved :
          {{(CW - 3) {1'b0}}, room};
      wire [CW-1:0] free = clamp_open ? open_load[CLAMP_CASE_HOLD[c]] :
          clamp_over_old ? over_free : moved;
      wire credit = !clamp_open && ((clamp_credit_old && !TAKE) ||
          (clamp_visit && refill_to_credit));

      // Above the new burst the count is lowered to THR_BURST less the credit and the holds.
      // The level exceeds THR_BURST exactly when the count exceeds that lowered count, or the
      // credit and the holds alone do, so the moved count meets one compare and no adder.
      wire [2:0] need = kept + {2'b00, credit};
      wire fit_idle = new_burst >= {{(CW - 3) {1'b0}}, need};
      wire fit_take = new_burst > {{(CW - 3) {1'b0}}, need};
      wire [CW-1:0] lowered = new_burst - {{(CW - 3) {1'b0}}, need};
      wire over_burst = !fit_idle || free > lowered;
      wire lowered_zero = lowered == {CW{1'b0}};
      wire lowered_one = lowered == {{(CW - 1) {1'b0}}, 1'b1};
      wire free_zero = free == {CW{1'b0}};
      wire free_one = free == {{(CW - 1) {1'b0}}, 1'b1};

      assign case_free_idle[c] = !over_burst ? free : fit_idle ? lowered : {CW{1'b0}};
      assign case_free_take[c] = !over_burst ? free : fit_take ? lowered :
          {{(CW - 1) {1'b0}}, 1'b1};
      assign case_zero_idle[c] = !over_burst ? free_zero : !fit_idle || lowered_zero;
      assign case_zero_take[c] = !over_burst ? free_zero : fit_take && lowered_zero;
      assign case_one_idle[c] = !over_burst ? free_one : fit_idle && lowered_one;
      assign case_one_take[c] = !over_burst ? free_one : !fit_take || lowered_one;
      assign case_credit_idle[c] = credit && (!over_burst || fit_idle);
      assign case_credit_take[c] = credit && (!over_burst || fit_take);
    end
  endgenerate

  reg [CW-1:0] clamp_free_idle;
  reg [CW-1:0] clamp_free_take;
  always @(*) begin : b_clamp_case
    integer n;
    clamp_free_idle = {CW{1'b0}};
    clamp_free_take = {CW{1'b0}};
    for (n = 0; n < CLAMP_CASES; n = n + 1) begin
      clamp_free_idle = clamp_free_idle | ({CW{clamp_case[n]}} & case_free_idle[n]);
      clamp_free_take = clamp_free_take | ({CW{clamp_case[n]}} & case_free_take[n]);
    end
  end

  wire clamp_zero_idle = |(clamp_case & case_zero_idle);
  wire clamp_zero_take = |(clamp_case & case_zero_take);
  wire clamp_one_idle = |(clamp_case & case_one_idle);
  wire clamp_one_take = |(clamp_case & case_one_take);
  wire clamp_credit_idle = |(clamp_case & case_credit_idle);
  wire clamp_credit_take = |(clamp_case & case_credit_take);

  // written session after the edge
  wire clamp_take_ready = chk_valid && en_reg[chk_session] && chk_session == clamp_session;
  wire clamp_take = chk_take && clamp_take_ready;
  wire [CW-1:0] clamp_free_next = clamp_take ? clamp_free_take : clamp_free_idle;
  wire clamp_zero_next = clamp_take ? clamp_zero_take : clamp_zero_idle;
  wire clamp_one_next = clamp_take ? clamp_one_take : clamp_one_idle;
  wire clamp_credit_next = clamp_take ? clamp_credit_take : clamp_credit_idle;

  wire [2:0] clamp_kept_less = wr_slots;
  wire [2:0] clamp_kept_more = wr_slots + 3'd1;
  wire clamp_over_idle = wr_host_hold ? {{(CW - 3) {1'b0}}, clamp_kept_more} > new_burst :
      {{(CW - 3) {1'b0}}, clamp_kept_less} > new_burst;
  wire clamp_over_take = wr_host_hold ? {{(CW - 3) {1'b0}}, clamp_kept_more} >= new_burst :
      {{(CW - 3) {1'b0}}, clamp_kept_less} >= new_burst;
  wire clamp_over_next = clamp_take ? clamp_over_take : clamp_over_idle;

  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_session
      localparam [SW-1:0] INDEX = g;

      // events of this session
      wire take_pending = take_reg && take_session_reg == INDEX;
      wire visit = scan_reg && scan_session_reg == INDEX;
      wire [2:0] slot_returns = slot_count(INDEX, slot_return, slot_session);
      wire [2:0] slot_holds = slot_count(INDEX, slot_kept, slot_session);

      // host events
      wire host_take_here = host_grab && host_take_session == INDEX;
      wire host_back_here = host_return && host_hold_reg && host_session_reg == INDEX;
      wire host_hold_here = host_grab ? host_take_session == INDEX :
          host_kept && host_session_reg == INDEX;
      wire host_from_credit = host_take_here && credit_reg[g];
      wire host_from_free = host_take_here && !credit_reg[g];
      wire step_up = host_back_here && !host_from_free;
      wire step_down = host_from_free && !host_back_here;

      // moves
      // The count is built for every host move and the host inputs pick one, so that they
      // reach the registers through a few gates. The refill toggles the bits in which two
      // counts built before it differ. A plain select of the two is folded back into the adder
      // by synthesis, which puts the refill at the start of its carry chain.
      wire refill_here = visit && refill_to_free;
      wire [CW-1:0] base = free_reg[g] + {{(CW - 3) {1'b0}}, slot_returns} -
          {{(CW - 1) {1'b0}}, take_pending};
      wire [CW-1:0] base_down = base - 1'b1;
      wire [CW-1:0] base_up = base + 1'b1;
      wire [CW-1:0] base_up_two = base + {{(CW - 2) {1'b0}}, 2'd2};
      wire [CW-1:0] moved_down = base_down ^ ({CW{refill_here}} & (base_down ^ base));
      wire [CW-1:0] moved_same = base ^ ({CW{refill_here}} & (base ^ base_up));
      wire [CW-1:0] moved_up = base_up ^ ({CW{refill_here}} & (base_up ^ base_up_two));
      wire same_zero = moved_same == {CW{1'b0}};
      wire same_one = moved_same == {{(CW - 1) {1'b0}}, 1'b1};
      wire same_two = moved_same == {{(CW - 2) {1'b0}}, 2'b10};
      wire same_full = moved_same == {CW{1'b1}};
      wire credit_moved = (credit_reg[g] && !host_from_credit) || (visit && refill_to_credit);
      assign free_base[g*CW+:CW] = base;

      // Over the burst, F and C are 0 and only returns reach F, up to THR_BURST less the holds.
      // THR_BURST is below the holds, so at most 4, and every term fits in three bits.
      wire burst_small = burst_reg[g][CW-1:3] == {(CW - 3) {1'b0}};
      wire [2:0] burst_low = burst_reg[g][2:0];
      wire [2:0] kept_less = slot_holds;
      wire [2:0] kept_more = slot_holds + 3'd1;
      wire [2:0] room_less = (burst_small && burst_low > kept_less) ? burst_low - kept_less : 3'd0;
      wire [2:0] room_more = (burst_small && burst_low > kept_more) ? burst_low - kept_more : 3'd0;
      wire over_less = burst_small && kept_less > burst_low;
      wire over_more = burst_small && kept_more > burst_low;

      // The room caps the moved count where it is the smaller.
      wire room_over = over_reg[g] && burst_small;
      wire down_low = moved_down[CW-1:3] == {(CW - 3) {1'b0}};
      wire same_low = moved_same[CW-1:3] == {(CW - 3) {1'b0}};
      wire up_low = moved_up[CW-1:3] == {(CW - 3) {1'b0}};
      wire cap_down = room_over && !(down_low && moved_down[2:0] < room_more);
      wire cap_same_less = room_over && !(same_low && moved_same[2:0] < room_less);
      wire cap_same_more = room_over && !(same_low && moved_same[2:0] < room_more);
      wire cap_up_less = room_over && !(up_low && moved_up[2:0] < room_less);
      wire cap_up_more = room_over && !(up_low && moved_up[2:0] < room_more);

      // loads
      wire load_open = open_valid && open_session == INDEX;
      wire load_en = en_load && cfg_wr_session == INDEX;
      wire load = load_open || load_en;
      wire [CW-1:0] load_less = load_open ? open_load[0] : en_load_free[0];
      wire [CW-1:0] load_more = load_open ? open_load[1] : en_load_free[1];
      wire load_less_zero = load_open ? open_load_zero[0] : en_load_zero[0];
      wire load_more_zero = load_open ? open_load_zero[1] : en_load_zero[1];
      wire load_less_one = load_open ? open_load_one[0] : en_load_one[0];
      wire load_more_one = load_open ? open_load_one[1] : en_load_one[1];

      // pick by the host inputs
      wire pick_down = !load && step_down;
      wire pick_same_less = !load && !step_up && !step_down && !host_hold_here;
      wire pick_same_more = !load && !step_up && !step_down && host_hold_here;
      wire pick_up_less = !load && step_up && !host_hold_here;
      wire pick_up_more = !load && step_up && host_hold_here;

      wire use_down = pick_down && !cap_down;
      wire use_same = (pick_same_less && !cap_same_less) || (pick_same_more && !cap_same_more);
      wire use_up = (pick_up_less && !cap_up_less) || (pick_up_more && !cap_up_more);
      wire use_room_less = (pick_same_less && cap_same_less) || (pick_up_less && cap_up_less);
      wire use_room_more = (pick_down && cap_down) || (pick_same_more && cap_same_more) ||
          (pick_up_more && cap_up_more);
      wire use_load_less = load && !host_hold_here;
      wire use_load_more = load && host_hold_here;

      wire [CW-1:0] free_pre = ({CW{use_down}} & moved_down) | ({CW{use_same}} & moved_same) |
          ({CW{use_up}} & moved_up) | {{(CW - 3) {1'b0}}, {3{use_room_less}} & room_less} |
          {{(CW - 3) {1'b0}}, {3{use_room_more}} & room_more} |
          ({CW{use_load_less}} & load_less) | ({CW{use_load_more}} & load_more);
      wire zero_pre = (use_down && same_one) || (use_same && same_zero) || (use_up && same_full) ||
          (use_room_less && room_less == 3'd0) || (use_room_more && room_more == 3'd0) ||
          (use_load_less && load_less_zero) || (use_load_more && load_more_zero);
      wire one_pre = (use_down && same_two) || (use_same && same_one) || (use_up && same_zero) ||
          (use_room_less && room_less == 3'd1) || (use_room_more && room_more == 3'd1) ||
          (use_load_less && load_less_one) || (use_load_more && load_more_one);
      wire credit_pre = !load && credit_moved;
      wire over_pre = host_hold_here ? over_more : over_less;

      wire clamp_here = wr_burst && cfg_wr_session == INDEX;
      assign free_next[g*CW+:CW] = clamp_here ? clamp_free_next : free_pre;
      assign credit_next[g] = clamp_here ? clamp_credit_next : credit_pre;
      assign zero_next[g] = clamp_here ? clamp_zero_next : zero_pre;
      assign one_next[g] = clamp_here ? clamp_one_next : one_pre;
      assign over_next[g] = clamp_here ? clamp_over_next : over_pre;
      assign phase_next[g] = !load && (phase_reg[g] ^ (visit && phase_toggle));

      // countdown
      wire period_here = wr_period && cfg_wr_session == INDEX;
      assign period_next[g*PW+:PW] = period_here ? cfg_wr_data : period_reg[g];
      assign countdown_next[g*PW+:PW] = (load || period_here) ? period_next[g*PW+:PW] :
          (visit && en_reg[g]) ? visit_countdown_next : countdown_reg[g];

      // host segments wait behind an ARM check of their session
      wire free_usable = !zero_reg[g] && !(one_reg[g] && take_pending);
      wire checked = chk_valid && chk_session == INDEX;
      assign host_ok[g] = !(en_reg[g] && host_en_reg[g]) ||
          (!checked && (credit_reg[g] || free_usable));
    end
  endgenerate

  // REGISTERS
  always @(posedge clk) begin : b_buckets
    integer i;
    if (rst) begin
      en_reg <= {SESSIONS{1'b0}};
      host_en_reg <= {SESSIONS{1'b0}};
      credit_reg <= {SESSIONS{1'b0}};
      phase_reg <= {SESSIONS{1'b0}};
      zero_reg <= {SESSIONS{1'b1}};
      one_reg <= {SESSIONS{1'b0}};
      over_reg <= {SESSIONS{1'b0}};
      for (i = 0; i < SESSIONS; i = i + 1) begin
        burst_reg[i] <= MST_THR_BURST_RESET;
        period_reg[i] <= MST_THR_PERIOD_RESET;
        free_reg[i] <= {CW{1'b0}};
        countdown_reg[i] <= {PW{1'b0}};
      end
    end else begin
      if (wr_en) en_reg[cfg_wr_session] <= cfg_wr_data[0];
      if (wr_host) host_en_reg[cfg_wr_session] <= cfg_wr_data[0];
      if (wr_burst) burst_reg[cfg_wr_session] <= new_burst;
      credit_reg <= credit_next;
      phase_reg <= phase_next;
      zero_reg <= zero_next;
      one_reg <= one_next;
      over_reg <= over_next;
      for (i = 0; i < SESSIONS; i = i + 1) begin
        period_reg[i] <= period_next[i*PW+:PW];
        free_reg[i] <= free_next[i*CW+:CW];
        countdown_reg[i] <= countdown_next[i*PW+:PW];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hold_reg <= {SLOTS{1'b0}};
      end_reg <= {SLOTS{1'b0}};
      end_sent_reg <= {SLOTS{1'b0}};
      host_hold_reg <= 1'b0;
      host_session_reg <= {SW{1'b0}};
      take_reg <= 1'b0;
      take_session_reg <= {SW{1'b0}};
      take_tag_reg <= 2'd0;
    end else begin
      hold_reg <= slot_kept;
      end_reg <= slot_end;
      end_sent_reg <= slot_end_sent;
      host_hold_reg <= host_after;
      host_session_reg <= host_after_session;
      take_reg <= take_now;
      take_session_reg <= chk_session;
      take_tag_reg <= chk_tag;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= 16'd0;
      scan_reg <= 1'b0;
      scan_session_reg <= {SW{1'b0}};
    end else begin
      tick_count_reg <= tick ? 16'd0 : tick_count_inc[15:0];
      if (tick) begin
        scan_reg <= 1'b1;
        scan_session_reg <= {SW{1'b0}};
      end else if (scan_reg) begin
        scan_reg <= scan_session_reg != LAST_SESSION;
        scan_session_reg <= scan_session_reg + 1'b1;
      end
    end
  end

  // READ-BACK
  always @(posedge clk) begin
    if (rst) begin
      rd_en <= 1'b0;
      rd_host <= 1'b0;
      rd_burst <= {CW{1'b0}};
      rd_period <= {PW{1'b0}};
      rd_tokens <= {CW{1'b0}};
    end else begin
      rd_en <= en_reg[rd_session];
      rd_host <= host_en_reg[rd_session];
      rd_burst <= burst_reg[rd_session];
      rd_period <= period_reg[rd_session];
      rd_tokens <= free_reg[rd_session] -
          {{(CW - 1) {1'b0}}, take_reg && take_session_reg == rd_session};
    end
  end

endmodule
