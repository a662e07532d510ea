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
    output wire [        SESSIONS-1:0] host_ok,
    input  wire                        host_take,
    input  wire [$clog2(SESSIONS)-1:0] host_take_session,
    input  wire                        host_return,
    input  wire                        host_spend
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

  wire host_back = host_hold_reg && host_return;
  wire host_kept = host_hold_reg && !host_return && !host_spend;
  wire host_grab = host_take && en_reg[host_take_session] && host_en_reg[host_take_session];
  wire host_after = host_grab || host_kept;
  wire [SW-1:0] host_after_session = host_grab ? host_take_session : host_session_reg;

  // Holds of one session after the edge, the ARM take of this edge left out.
  function [2:0] kept_count;
    input [SW-1:0] session;
    input [SLOTS-1:0] kept_slots;
    input [SLOTS*SW-1:0] kept_sessions;
    input host_bit;
    input [SW-1:0] host_sess;
    integer n;
    begin
      kept_count = {2'b00, host_bit && host_sess == session};
      for (n = 0; n < SLOTS; n = n + 1) begin
        kept_count = kept_count +
            {2'b00, kept_slots[n] && kept_sessions[n*SW+:SW] == session};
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
  wire host_waiting = en_reg[visit_session] && host_en_reg[visit_session] &&
      host_pending[visit_session] && !visit_credit;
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
  // THR_BURST, or the holds where they exceed it.
  wire [2:0] open_kept =
      kept_count(open_session, slot_kept, slot_session, host_after, host_after_session);
  wire [2:0] wr_kept =
      kept_count(cfg_wr_session, slot_kept, slot_session, host_after, host_after_session);
  wire [CW-1:0] open_burst = burst_reg[open_session];
  wire [CW-1:0] wr_burst_old = burst_reg[cfg_wr_session];
  wire [CW-1:0] open_load = (open_burst > {{(CW - 3) {1'b0}}, open_kept}) ?
      open_burst - {{(CW - 3) {1'b0}}, open_kept} : {CW{1'b0}};
  wire [CW-1:0] en_load_free = (wr_burst_old > {{(CW - 3) {1'b0}}, wr_kept}) ?
      wr_burst_old - {{(CW - 3) {1'b0}}, wr_kept} : {CW{1'b0}};

  // PER-SESSION UPDATE
  wire [SESSIONS*CW-1:0] free_pre;  // after every change but the clamp of a BURST write
  wire [SESSIONS-1:0] credit_pre;
  wire [SESSIONS*CW-1:0] free_next;
  wire [SESSIONS-1:0] credit_next;
  wire [SESSIONS-1:0] phase_next;
  wire [SESSIONS-1:0] zero_next;
  wire [SESSIONS-1:0] one_next;
  wire [SESSIONS-1:0] over_next;
  wire [SESSIONS*PW-1:0] countdown_next;
  wire [SESSIONS*PW-1:0] period_next;

  // CLAMP OF A BURST WRITE
  // The written session's free_pre and credit_pre are built again here from its own registers,
  // so the clamp does not wait for a 64-way read behind the per-session adders. An enable load
  // never meets the clamp, because both are writes. The take of this edge is still in
  // clamp_free, so the floor of the written session is 1 when it takes and 0 otherwise. Both
  // results are ready before chk_take selects one.
  wire [SW-1:0] clamp_session = cfg_wr_session;
  wire clamp_visit = scan_reg && scan_session_reg == clamp_session;
  wire clamp_take_pending = take_reg && take_session_reg == clamp_session;
  wire clamp_host_take = host_grab && host_take_session == clamp_session;
  wire clamp_credit_old = credit_reg[clamp_session];

  reg [2:0] clamp_returns;
  always @(*) begin : b_clamp_returns
    integer n;
    clamp_returns = {2'b00, host_back && host_session_reg == clamp_session};
    for (n = 0; n < SLOTS; n = n + 1) begin
      clamp_returns = clamp_returns + {2'b00, slot_return[n] && slot_sess[n] == clamp_session};
    end
  end

  wire [2:0] clamp_up = clamp_returns + {2'b00, clamp_visit && refill_to_free};
  wire [1:0] clamp_down = {1'b0, clamp_take_pending} + {1'b0, clamp_host_take && !clamp_credit_old};
  wire [CW-1:0] clamp_moved = free_reg[clamp_session] + {{(CW - 3) {1'b0}}, clamp_up} -
      {{(CW - 2) {1'b0}}, clamp_down};
  wire clamp_burst_small = wr_burst_old[CW-1:3] == {(CW - 3) {1'b0}};
  wire [2:0] clamp_room = (clamp_burst_small && wr_burst_old[2:0] > wr_kept) ?
      wr_burst_old[2:0] - wr_kept : 3'd0;
  wire clamp_room_short = clamp_burst_small && clamp_moved < {{(CW - 3) {1'b0}}, clamp_room};
  wire [CW-1:0] clamp_over_free = (!clamp_burst_small || clamp_room_short) ? clamp_moved :
      {{(CW - 3) {1'b0}}, clamp_room};
  wire clamp_open = open_valid && open_session == clamp_session;
  wire [CW-1:0] clamp_free = clamp_open ? open_load :
      over_reg[clamp_session] ? clamp_over_free : clamp_moved;
  wire clamp_credit = !clamp_open && ((clamp_credit_old && !clamp_host_take) ||
      (clamp_visit && refill_to_credit));

  wire [CW+1:0] clamp_level = {2'b00, clamp_free} + {{(CW + 1) {1'b0}}, clamp_credit} +
      {{(CW - 1) {1'b0}}, wr_kept};
  wire clamp_over_burst = clamp_level > {2'b00, new_burst};
  wire [CW+1:0] clamp_excess = clamp_level - {2'b00, new_burst};
  wire clamp_take = take_now && chk_session == clamp_session;
  wire clamp_fit_idle = {2'b00, clamp_free} >= clamp_excess;
  wire clamp_fit_take = {2'b00, clamp_free} > clamp_excess;
  wire clamp_fit = clamp_take ? clamp_fit_take : clamp_fit_idle;
  wire [CW-1:0] clamp_lowered = clamp_free - clamp_excess[CW-1:0];
  wire [CW-1:0] clamp_free_next = clamp_fit ? clamp_lowered : {{(CW - 1) {1'b0}}, clamp_take};
  wire clamp_credit_next = clamp_fit && clamp_credit;
  wire clamp_zero = clamp_fit ? clamp_lowered == {CW{1'b0}} : !clamp_take;
  wire clamp_one = clamp_fit ? clamp_lowered == {{(CW - 1) {1'b0}}, 1'b1} : clamp_take;
  wire clamp_over_idle = {{(CW - 3) {1'b0}}, wr_kept} > new_burst;
  wire clamp_over_take = {{(CW - 3) {1'b0}}, wr_kept} >= new_burst;
  wire clamp_over = clamp_take ? clamp_over_take : clamp_over_idle;

  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_session
      localparam [SW-1:0] INDEX = g;

      // events of this session
      wire take_pending = take_reg && take_session_reg == INDEX;
      wire visit = scan_reg && scan_session_reg == INDEX;
      wire host_take_here = host_grab && host_take_session == INDEX;
      wire host_from_credit = host_take_here && credit_reg[g];
      wire host_from_free = host_take_here && !credit_reg[g];

      reg [2:0] returns;
      reg [2:0] kept;
      always @(*) begin : b_count
        integer n;
        returns = {2'b00, host_back && host_session_reg == INDEX};
        kept = {2'b00, host_after && host_after_session == INDEX};
        for (n = 0; n < SLOTS; n = n + 1) begin
          returns = returns + {2'b00, slot_return[n] && slot_sess[n] == INDEX};
          kept = kept + {2'b00, slot_kept[n] && slot_sess[n] == INDEX};
        end
      end

      // moves
      wire [2:0] up = returns + {2'b00, visit && refill_to_free};
      wire [1:0] down = {1'b0, take_pending} + {1'b0, host_from_free};
      wire [CW-1:0] free_moved = free_reg[g] + {{(CW - 3) {1'b0}}, up} -
          {{(CW - 2) {1'b0}}, down};
      wire credit_moved = (credit_reg[g] && !host_from_credit) || (visit && refill_to_credit);

      // Over the burst, F and C are 0 and only returns reach F, up to THR_BURST less the holds.
      // THR_BURST is below the holds, so at most 4, and every term fits in three bits.
      wire burst_small = burst_reg[g][CW-1:3] == {(CW - 3) {1'b0}};
      wire [2:0] burst_low = burst_reg[g][2:0];
      wire [2:0] over_room = (burst_small && burst_low > kept) ? burst_low - kept : 3'd0;
      wire room_short = burst_small && free_moved < {{(CW - 3) {1'b0}}, over_room};
      wire [CW-1:0] free_over = (!burst_small || room_short) ? free_moved :
          {{(CW - 3) {1'b0}}, over_room};

      // loads
      wire load_open = open_valid && open_session == INDEX;
      wire load_en = en_load && cfg_wr_session == INDEX;
      wire load = load_open || load_en;

      assign free_pre[g*CW+:CW] = load_open ? open_load : load_en ? en_load_free :
          over_reg[g] ? free_over : free_moved;
      assign credit_pre[g] = !load && credit_moved;

      wire clamp_here = wr_burst && cfg_wr_session == INDEX;
      wire clamp_apply = clamp_here && clamp_over_burst;
      assign free_next[g*CW+:CW] = clamp_apply ? clamp_free_next : free_pre[g*CW+:CW];
      assign credit_next[g] = clamp_apply ? clamp_credit_next : credit_pre[g];
      assign zero_next[g] = clamp_apply ? clamp_zero : free_pre[g*CW+:CW] == {CW{1'b0}};
      assign one_next[g] = clamp_apply ? clamp_one :
          free_pre[g*CW+:CW] == {{(CW - 1) {1'b0}}, 1'b1};
      assign over_next[g] = clamp_here ? clamp_over : burst_small && kept > burst_low;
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
