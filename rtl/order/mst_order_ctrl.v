// Strategy port, order slots, start decision and final status.
module mst_order_ctrl #(
    parameter integer SPEC_EN  = 1,
    parameter integer INSTR_EN = 1
) (
    input wire clk,
    input wire rst,

    // STRATEGY PORT
    input  wire        s_strat_valid,
    output wire        s_strat_ready,
    input  wire [ 1:0] s_strat_op,
    input  wire [ 1:0] s_strat_tag,
    input  wire [ 5:0] s_strat_session,
    input  wire [ 2:0] s_strat_template,
    input  wire [ 1:0] s_strat_field,
    input  wire [63:0] s_strat_value,
    input  wire        s_strat_commit,
    input  wire        s_strat_abort,

    output wire        m_strat_status_valid,
    output wire [ 1:0] m_strat_status_tag,
    output wire [15:0] m_strat_status_order_id,
    output wire [ 5:0] m_strat_status_session,
    output wire [ 3:0] m_strat_status_code,

    // TEMPLATE METADATA
    output wire        ord_meta_rd_en,
    output wire [ 8:0] ord_meta_rd_addr,
    input  wire        tpl_meta_valid,
    input  wire [ 8:0] tpl_meta_len,
    input  wire [15:0] tpl_meta_psum,
    input  wire [ 3:0] tpl_meta_fld_en,
    input  wire [ 7:0] tpl_meta_fld_kind,
    input  wire        tpl_meta_slot_en,
    input  wire        tpl_meta_trl_en,
    output wire [ 3:0] ord_tmpl_busy,
    output wire [35:0] ord_tmpl_index,

    // SESSION STATE
    input wire [63:0] eng_sendable,
    input wire [63:0] eng_data_ok,       // may still send an order armed before a close
    input wire [63:0] stb_spec_mode,
    input wire [63:0] stb_vlan_on_vec,
    input wire        eng_reset_stb,
    input wire [ 5:0] eng_reset_session,

    output wire [ 5:0] ord_uw_session,
    input  wire [16:0] sqa_uw_bytes,
    input  wire        sqa_uw_idle,
    output wire        ord_blocked_valid,
    output wire [ 5:0] ord_blocked_session,
    input  wire        eng_una_valid,        // window update of the engine
    input  wire [ 5:0] eng_una_session,

    // ORDER BLOCKS
    output wire       ord_rsv_req,
    output wire [1:0] ord_rsv_count,
    input  wire       rtb_rsv_ok,
    output wire       ord_rsv_release,
    output wire [3:0] ord_rsv_release_count,

    // START
    input  wire        sch_order_ok,
    input  wire        mtx_next_lane4,
    output wire        ord_pending,
    output wire        ord_start,
    output wire [ 1:0] ord_start_tag,
    output wire [ 5:0] ord_start_session,
    output wire [ 2:0] ord_start_tmpl,
    output wire [ 8:0] ord_start_len,
    output wire [15:0] ord_start_psum,
    output wire        ord_start_lane4,

    output wire [63:0] ord_busy,

    // EVENTS
    output wire        ord_evt_valid,
    output wire [ 2:0] ord_evt_kind,
    output wire [ 1:0] ord_evt_tag,
    output wire [ 5:0] ord_evt_session,
    output wire [15:0] ord_evt_order_id,
    output wire [ 3:0] ord_evt_status,
    output wire [ 2:0] ord_evt_template,
    output wire [23:0] ord_evt_arm_time,  // low bits of the edge of the ARM
    input  wire [23:0] cycle_count_low,

    // PATCHER
    output wire        ord_fld_wr,
    output wire [ 1:0] ord_fld_tag,
    output wire [ 1:0] ord_fld_index,
    output wire [63:0] ord_fld_value,
    output wire        ord_open_req,       // opens the slot with rtb_rsv_ok
    output wire [ 1:0] ord_open_tag,
    output wire [ 5:0] ord_open_session,
    output wire [15:0] ord_open_order_id,
    output wire [ 3:0] ord_slot_commit,
    output wire [ 3:0] ord_slot_kill,
    input  wire [ 3:0] pt_rc_busy,
    input  wire [ 3:0] pt_rc_fail,
    input  wire        pt_done_valid,
    input  wire [ 1:0] pt_done_tag,
    input  wire        pt_done_good,
    input  wire [ 3:0] pt_done_code,

    // THROTTLE
    input  wire [15:0] cfg_thr_tick_cycles,
    input  wire        thr_wr_valid,
    input  wire [ 5:0] thr_wr_session,
    input  wire [ 1:0] thr_wr_sel,
    input  wire [15:0] thr_wr_data,
    input  wire        thr_open_valid,
    input  wire [ 5:0] thr_open_session,
    input  wire [ 5:0] thr_rd_session,
    output wire        thr_rd_en,
    output wire        thr_rd_host,
    output wire [ 9:0] thr_rd_burst,
    output wire [15:0] thr_rd_period,
    output wire [ 9:0] thr_rd_tokens,
    input  wire [63:0] rtb_host_pending,
    input  wire [63:0] rtb_host_behind,
    output wire [63:0] thr_host_ok,
    input  wire        sch_thr_take,
    input  wire [ 5:0] sch_thr_take_session,
    input  wire        sch_thr_return,
    input  wire        sch_thr_spend,
    input  wire [63:0] sch_host_served,

    // INSTRUMENTATION
    input wire ins_evt_hold  // the presented event is not taken in this cycle
);

  `include "mst_defs.vh"

  localparam integer SLOTS = MST_SLOTS;
  localparam integer STATUS_DEPTH = 8;
  localparam integer EVT_DEPTH = 16;
  localparam integer EVT_OWED = SLOTS + 4;  // events that can follow an accepted beat
  localparam integer EVT_COUNT_W = $clog2(EVT_DEPTH + 1);
  localparam integer EVT_READY_LIMIT = EVT_DEPTH - EVT_OWED;
  localparam [EVT_COUNT_W-1:0] EVT_READY_MAX = EVT_READY_LIMIT[EVT_COUNT_W-1:0];
  localparam integer READY_FREE = 5;
  localparam integer READY_LIMIT = STATUS_DEPTH - READY_FREE;
  localparam [3:0] READY_COUNT_MAX = READY_LIMIT[3:0];

  // SLOT STATES
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_ARMING = 2'd1;  // metadata read in flight, resolves on the next edge
  localparam [1:0] SLOT_OPEN = 2'd2;
  localparam [1:0] SLOT_ACTIVE = 2'd3;  // frame started

  // SLOT REGISTERS
  reg [1:0] state_reg[0:SLOTS-1];
  reg [1:0] state_next[0:SLOTS-1];
  reg [MST_SESSION_W-1:0] session_reg[0:SLOTS-1];
  reg [MST_TMPL_W-1:0] tmpl_reg[0:SLOTS-1];
  reg [MST_ORDER_ID_W-1:0] order_id_reg[0:SLOTS-1];
  reg [MST_PLEN_W-1:0] len_reg[0:SLOTS-1];
  reg [15:0] psum_reg[0:SLOTS-1];
  reg [3:0] fld_en_reg[0:SLOTS-1];
  reg [3:0] present_reg[0:SLOTS-1];
  reg [3:0] present_next[0:SLOTS-1];
  reg [SLOTS-1:0] committed_reg;
  reg [SLOTS-1:0] committed_next;
  reg [SLOTS-1:0] wnd_wait_reg;
  reg [SLOTS-1:0] wnd_wait_next;
  reg [SLOTS-1:0] blocked_sent_reg;  // BLOCKED raised for this wait
  reg [SLOTS-1:0] blocked_sent_next;
  reg [SLOTS-1:0] wnd_update_reg;  // window update of the slot's session
  reg [SLOTS-1:0] skip_reg;
  reg [SLOTS-1:0] skip_next;
  reg [SLOTS-1:0] kill_reg;
  reg [SLOTS-1:0] kill_next;
  reg [3:0] kill_code_reg[0:SLOTS-1];
  reg [3:0] kill_code_next[0:SLOTS-1];
  reg [1:0] credit_reg[0:SLOTS-1];
  reg [SLOTS-1:0] arm_commit_reg;
  reg [SLOTS-1:0] arm_abort_reg;
  reg [SLOTS*SLOTS-1:0] older_reg;  // bit j*SLOTS+i: slot j was armed before slot i
  reg [MST_ORDER_ID_W-1:0] order_count_reg;

  // START OUTPUT REGISTERS
  reg start_reg;
  reg [1:0] start_tag_reg;
  reg [MST_SESSION_W-1:0] start_session_reg;
  reg pending_reg;
  reg start_lane4_reg;
  reg release_reg;
  reg [3:0] release_count_reg;
  reg blocked_valid_reg;
  reg [5:0] blocked_session_reg;
  reg [63:0] busy_reg;

  wire [$clog2(STATUS_DEPTH+1)-1:0] status_count;
  wire [EVT_COUNT_W-1:0] evt_count;  // queue and its input stage
  wire evt_room = (INSTR_EN == 0) || (evt_count <= EVT_READY_MAX);
  wire ready = !rst && (status_count <= READY_COUNT_MAX) && evt_room;
  wire accept = s_strat_valid && ready;
  wire beat_arm = accept && s_strat_op == MST_OP_ARM;
  wire beat_field = accept && s_strat_op == MST_OP_FIELD;
  wire beat_ctrl = accept && s_strat_op == MST_OP_CTRL;
  wire [1:0] tag = s_strat_tag;

  // SLOT VECTORS
  wire [SLOTS-1:0] slot_arming;
  wire [SLOTS-1:0] slot_open;
  wire [SLOTS-1:0] slot_live;
  wire [SLOTS*MST_SESSION_W-1:0] session_vec;
  wire [SLOTS*MST_PLEN_W-1:0] len_vec;
  wire [SLOTS*MST_TMPL_W-1:0] tmpl_vec;
  wire [SLOTS*MST_ORDER_ID_W-1:0] order_id_vec;
  wire [SLOTS*2-1:0] state_vec;
  wire [SLOTS*MST_FIELDS-1:0] fld_en_vec;
  wire [SLOTS*MST_FIELDS-1:0] present_vec;
  wire [SLOTS*MST_STATUS_W-1:0] kill_code_vec;
  wire [SLOTS*2-1:0] credit_vec;

  integer i;
  integer j;
  genvar g;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot_vec
      assign slot_arming[g] = state_reg[g] == SLOT_ARMING;
      assign slot_open[g] = state_reg[g] == SLOT_OPEN;
      assign slot_live[g] = state_reg[g] != SLOT_FREE;
      assign session_vec[g*MST_SESSION_W+:MST_SESSION_W] = session_reg[g];
      assign len_vec[g*MST_PLEN_W+:MST_PLEN_W] = len_reg[g];
      assign tmpl_vec[g*MST_TMPL_W+:MST_TMPL_W] = tmpl_reg[g];
      assign order_id_vec[g*MST_ORDER_ID_W+:MST_ORDER_ID_W] = order_id_reg[g];
      assign state_vec[g*2+:2] = state_reg[g];
      assign fld_en_vec[g*MST_FIELDS+:MST_FIELDS] = fld_en_reg[g];
      assign present_vec[g*MST_FIELDS+:MST_FIELDS] = present_reg[g];
      assign kill_code_vec[g*MST_STATUS_W+:MST_STATUS_W] = kill_code_reg[g];
      assign credit_vec[g*2+:2] = credit_reg[g];
    end
  endgenerate

  // ARM RESOLUTION
  wire arming_any;
  wire [1:0] arming_tag;
  wire [5:0] arming_session;
  wire arm_ok;
  wire [3:0] arm_code;
  wire [1:0] arm_blocks;
  wire thr_throttled;

  mst_order_arm u_arm (
      .slot_arming      (slot_arming),
      .slot_live        (slot_live),
      .session          (session_vec),
      .wnd_wait         (wnd_wait_reg),
      .thr_throttled    (thr_throttled),
      .eng_sendable     (eng_sendable),
      .eng_reset_stb    (eng_reset_stb),
      .eng_reset_session(eng_reset_session),
      .tpl_meta_valid   (tpl_meta_valid),
      .tpl_meta_len     (tpl_meta_len),
      .ord_rsv_req      (ord_rsv_req),
      .ord_rsv_count    (ord_rsv_count),
      .rtb_rsv_ok       (rtb_rsv_ok),
      .arming_any       (arming_any),
      .arming_tag       (arming_tag),
      .arming_session   (arming_session),
      .arm_ok           (arm_ok),
      .arm_code         (arm_code),
      .arm_blocks       (arm_blocks)
  );

  // START CANDIDATE
  wire [SLOTS-1:0] spec_slot;  // speculative order, built with SPEC_EN only
  wire [SLOTS-1:0] late_due;  // speculative order with a field due before its start edge
  wire [SLOTS-1:0] eligible;
  wire candidate_any;
  wire [1:0] candidate_tag;
  wire window_ok;

  mst_order_pick u_pick (
      .slot_open        (slot_open),
      .slot_live        (slot_live),
      .session          (session_vec),
      .len              (len_vec),
      .older            (older_reg),
      .spec             (spec_slot),
      .committed        (committed_reg),
      .wnd_wait         (wnd_wait_reg),
      .skip             (skip_reg),
      .eng_data_ok      (eng_data_ok),
      .eng_reset_stb    (eng_reset_stb),
      .eng_reset_session(eng_reset_session),
      .pt_rc_busy       (pt_rc_busy),
      .pt_rc_fail       (pt_rc_fail),
      .ord_uw_session   (ord_uw_session),
      .sqa_uw_bytes     (sqa_uw_bytes),
      .eligible         (eligible),
      .candidate_any    (candidate_any),
      .candidate_tag    (candidate_tag),
      .window_ok        (window_ok)
  );

  // The scheduler sees a start only after it, so no start follows one directly.
  wire start_turn = candidate_any && window_ok && sch_order_ok && !start_reg;

  wire late_at_start = start_turn && late_due[candidate_tag];

  // BEAT DECODE
  wire beat_rej_tag = beat_arm && state_reg[tag] != SLOT_FREE;
  wire beat_arm_new = beat_arm && state_reg[tag] == SLOT_FREE;

  assign ord_fld_tag = tag;
  assign ord_fld_index = s_strat_field;
  assign ord_fld_value = s_strat_value;

  assign ord_meta_rd_en = beat_arm_new;
  assign ord_meta_rd_addr = {s_strat_session, s_strat_template};

  // SPECULATIVE START
  // Without SPEC_EN every order is conservative, and its commit waits for every field, so no
  // field can be missing at its start.
  generate
    if (SPEC_EN != 0) begin : g_spec
      reg [SLOTS-1:0] arming_vec;
      always @(*) begin
        for (i = 0; i < SLOTS; i = i + 1) begin
          arming_vec[i] = state_reg[i] == SLOT_ARMING;
        end
      end

      mst_order_spec u_spec (
          .clk              (clk),
          .arm_new          (beat_arm_new),
          .arm_tag          (tag),
          .arm_spec_mode    (stb_spec_mode[s_strat_session]),
          .arming           (arming_vec),
          .arming_vlan      (stb_vlan_on_vec[arming_session]),
          .tpl_meta_fld_en  (tpl_meta_fld_en),
          .tpl_meta_fld_kind(tpl_meta_fld_kind),
          .tpl_meta_slot_en (tpl_meta_slot_en),
          .tpl_meta_trl_en  (tpl_meta_trl_en),
          .next_lane4       (mtx_next_lane4),
          .present          (present_vec),
          .spec             (spec_slot),
          .late_due         (late_due)
      );
    end else begin : g_no_spec
      assign spec_slot = {SLOTS{1'b0}};
      assign late_due  = {SLOTS{1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */
      wire spec_inputs_unused = ^{
        stb_spec_mode, stb_vlan_on_vec, tpl_meta_fld_kind, tpl_meta_slot_en, tpl_meta_trl_en
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // PERSIST REQUEST
  // An order short of window on a session with nothing in flight would wait for an ACK that
  // never comes, so the scheduler is told and the engine probes the window. The engine stops
  // probing at every update that leaves the window nonzero, even at an unchanged value, so the
  // order is reported again after each update of its session. The update is taken one edge
  // late, when the read port already shows it.
  wire blocked_now = candidate_any && !window_ok && sqa_uw_idle && !blocked_sent_reg[candidate_tag];

  // SLOT NEXT STATE FOR EVERY OUTCOME
  // The window answer and the scheduler's grant arrive late in the cycle, and a start that finds
  // a field due ends its order on the spot. The patcher's done answer comes nearly as late and
  // ends a frame on the wire. The slot logic is therefore built for each outcome of the late
  // miss at the start (bit 2), the done answer (bit 1) and its good flag (bit 0), and they only
  // select at the end. A late miss needs the start turn, so its copies see the window open and
  // no persist request.
  localparam integer OUTCOMES = 8;

  wire [2:0] outcome = {late_at_start, pt_done_valid, pt_done_good};

  wire [OUTCOMES*SLOTS*2-1:0] outcome_state_next;
  wire [OUTCOMES*SLOTS*MST_FIELDS-1:0] outcome_present_next;
  wire [OUTCOMES*SLOTS-1:0] outcome_committed_next;
  wire [OUTCOMES*SLOTS-1:0] outcome_wnd_wait_next;
  wire [OUTCOMES*SLOTS-1:0] outcome_blocked_sent_next;
  wire [OUTCOMES*SLOTS-1:0] outcome_kill_next;
  wire [OUTCOMES*SLOTS*MST_STATUS_W-1:0] outcome_kill_code_next;
  wire [OUTCOMES*SLOTS-1:0] outcome_final_valid;
  wire [OUTCOMES*SLOTS*MST_STATUS_W-1:0] outcome_final_code;
  wire [OUTCOMES*4-1:0] outcome_release_sum;
  wire [OUTCOMES-1:0] outcome_arm_event;
  wire [OUTCOMES-1:0] outcome_start_now;
  wire [OUTCOMES-1:0] outcome_field_ok;
  wire [OUTCOMES-1:0] outcome_beat_protocol;
  wire [OUTCOMES-1:0] outcome_beat_commit;

  generate
    for (g = 0; g < OUTCOMES; g = g + 1) begin : g_outcome
      mst_order_slots u_slots (
          .state            (state_vec),
          .session          (session_vec),
          .fld_en           (fld_en_vec),
          .present          (present_vec),
          .committed        (committed_reg),
          .wnd_wait         (wnd_wait_reg),
          .blocked_sent     (blocked_sent_reg),
          .wnd_update       (wnd_update_reg),
          .kill             (kill_reg),
          .kill_code        (kill_code_vec),
          .credit           (credit_vec),
          .arm_commit       (arm_commit_reg),
          .arm_abort        (arm_abort_reg),
          .tpl_meta_fld_en  (tpl_meta_fld_en),
          .arm_ok           (arm_ok),
          .arm_code         (arm_code),
          .arm_blocks       (arm_blocks),
          .eng_reset_stb    (eng_reset_stb),
          .eng_reset_session(eng_reset_session),
          .pt_rc_fail       (pt_rc_fail),
          .pt_done_valid    ((g / 2) % 2 != 0),
          .pt_done_tag      (pt_done_tag),
          .pt_done_good     (g % 2 != 0),
          .pt_done_code     (pt_done_code),
          .beat_field       (beat_field),
          .beat_ctrl        (beat_ctrl),
          .beat_arm_new     (beat_arm_new),
          .tag              (tag),
          .field            (s_strat_field),
          .commit           (s_strat_commit),
          .abort            (s_strat_abort),
          .candidate_any    (candidate_any),
          .candidate_tag    (candidate_tag),
          .start_turn       (g >= 4 || start_turn),
          .window_ok        (g >= 4 || window_ok),
          .blocked_now      (g < 4 && blocked_now),
          .late_at_start    (g >= 4),
          .state_next       (outcome_state_next[g*SLOTS*2+:SLOTS*2]),
          .present_next     (outcome_present_next[g*SLOTS*MST_FIELDS+:SLOTS*MST_FIELDS]),
          .committed_next   (outcome_committed_next[g*SLOTS+:SLOTS]),
          .wnd_wait_next    (outcome_wnd_wait_next[g*SLOTS+:SLOTS]),
          .blocked_sent_next(outcome_blocked_sent_next[g*SLOTS+:SLOTS]),
          .kill_next        (outcome_kill_next[g*SLOTS+:SLOTS]),
          .kill_code_next   (outcome_kill_code_next[g*SLOTS*MST_STATUS_W+:SLOTS*MST_STATUS_W]),
          .final_valid      (outcome_final_valid[g*SLOTS+:SLOTS]),
          .final_code       (outcome_final_code[g*SLOTS*MST_STATUS_W+:SLOTS*MST_STATUS_W]),
          .release_sum      (outcome_release_sum[g*4+:4]),
          .arm_event        (outcome_arm_event[g]),
          .start_now        (outcome_start_now[g]),
          .field_ok         (outcome_field_ok[g]),
          .beat_protocol    (outcome_beat_protocol[g]),
          .beat_commit      (outcome_beat_commit[g])
      );
    end
  endgenerate

  // OUTCOME SELECT
  // The throttle's slot ends are formed for every outcome as well, so that the done answer
  // reaches them through the select alone.
  reg [OUTCOMES*SLOTS-1:0] outcome_thr_end;
  reg [OUTCOMES*SLOTS-1:0] outcome_thr_end_sent;
  reg [OUTCOMES-1:0] outcome_chk_take;
  integer set;
  always @(*) begin
    for (set = 0; set < OUTCOMES; set = set + 1) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        outcome_thr_end[set*SLOTS+i] = outcome_final_valid[set*SLOTS+i] &&
            (state_reg[i] == SLOT_OPEN || state_reg[i] == SLOT_ACTIVE);
        outcome_thr_end_sent[set*SLOTS+i] = outcome_thr_end[set*SLOTS+i] &&
            outcome_final_code[(set*SLOTS+i)*MST_STATUS_W+:MST_STATUS_W] == MST_ST_SENT;
      end
      outcome_chk_take[set] = arming_any && arm_ok &&
          !outcome_final_valid[set*SLOTS+{30'd0, arming_tag}];
    end
  end

  wire start_now = outcome_start_now[outcome];
  wire arm_event = outcome_arm_event[outcome];
  wire thr_chk_take = outcome_chk_take[outcome];
  wire [SLOTS-1:0] thr_slot_end = outcome_thr_end[outcome*SLOTS+:SLOTS];
  wire [SLOTS-1:0] thr_slot_end_sent = outcome_thr_end_sent[outcome*SLOTS+:SLOTS];

  // Read only by the bound checker, because every reader takes its own outcome's copy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS-1:0] final_valid = outcome_final_valid[outcome*SLOTS+:SLOTS];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [3:0] release_sum;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      state_next[i] = outcome_state_next[(outcome*SLOTS+i)*2+:2];
      present_next[i] = outcome_present_next[(outcome*SLOTS+i)*MST_FIELDS+:MST_FIELDS];
      kill_code_next[i] = outcome_kill_code_next[(outcome*SLOTS+i)*MST_STATUS_W+:MST_STATUS_W];
    end
    committed_next = outcome_committed_next[outcome*SLOTS+:SLOTS];
    wnd_wait_next = outcome_wnd_wait_next[outcome*SLOTS+:SLOTS];
    blocked_sent_next = outcome_blocked_sent_next[outcome*SLOTS+:SLOTS];
    kill_next = outcome_kill_next[outcome*SLOTS+:SLOTS];
    release_sum = outcome_release_sum[outcome*4+:4];
  end

  // The field write is lost only where the late miss takes the beat's slot, so the window
  // answer meets it in the last gates. The done answer picks both terms just before, from
  // results built for each of its values.
  wire late_pending = candidate_any && !start_reg && late_due[candidate_tag] && sch_order_ok;
  reg [1:0] field_base;
  reg [1:0] field_lost;
  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      field_base[i] = outcome_field_ok[{1'b0, pt_done_valid, i[0]}];
      field_lost[i] = late_pending && !outcome_field_ok[{1'b1, pt_done_valid, i[0]}];
    end
  end
  assign ord_fld_wr = field_base[pt_done_good] && !(field_lost[pt_done_good] && window_ok);

  // WINDOW SKIP
  always @(*) begin
    skip_next = (eligible & ~skip_reg) != {SLOTS{1'b0}} ? skip_reg : {SLOTS{1'b0}};
    if (candidate_any && !window_ok) skip_next[candidate_tag] = 1'b1;
  end

  // SLOT REGISTERS
  // The session index is reset because a free slot still drives the usable-window read port.
  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (rst) session_reg[i] <= {MST_SESSION_W{1'b0}};
      else if (beat_arm_new && tag == i[1:0]) session_reg[i] <= s_strat_session;
    end
  end

  // A PROTOCOL status on a tag unused since reset reports order id 0.
  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (rst) order_id_reg[i] <= {MST_ORDER_ID_W{1'b0}};
      else if (beat_arm_new && tag == i[1:0]) order_id_reg[i] <= order_count_reg;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (beat_arm_new && tag == i[1:0]) begin
        tmpl_reg[i]       <= s_strat_template;
        arm_commit_reg[i] <= s_strat_commit;
        arm_abort_reg[i]  <= s_strat_abort;
      end
      if (state_reg[i] == SLOT_ARMING) begin
        len_reg[i]    <= tpl_meta_len;
        psum_reg[i]   <= tpl_meta_psum;
        fld_en_reg[i] <= tpl_meta_fld_en;
        credit_reg[i] <= arm_blocks;
      end
      present_reg[i]   <= present_next[i];
      kill_code_reg[i] <= kill_code_next[i];
    end
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < SLOTS; i = i + 1) state_reg[i] <= SLOT_FREE;
      committed_reg       <= {SLOTS{1'b0}};
      wnd_wait_reg        <= {SLOTS{1'b0}};
      skip_reg            <= {SLOTS{1'b0}};
      blocked_sent_reg    <= {SLOTS{1'b0}};
      wnd_update_reg      <= {SLOTS{1'b0}};
      blocked_valid_reg   <= 1'b0;
      blocked_session_reg <= 6'd0;
      kill_reg            <= {SLOTS{1'b0}};
      older_reg           <= {SLOTS * SLOTS{1'b0}};
      order_count_reg     <= {MST_ORDER_ID_W{1'b0}};
      start_reg           <= 1'b0;
      start_tag_reg       <= 2'd0;
      start_session_reg   <= {MST_SESSION_W{1'b0}};
      pending_reg         <= 1'b0;
      start_lane4_reg     <= 1'b0;
      release_reg         <= 1'b0;
      release_count_reg   <= 4'd0;
      busy_reg            <= 64'd0;
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) state_reg[i] <= state_next[i];
      committed_reg     <= committed_next;
      wnd_wait_reg      <= wnd_wait_next;
      skip_reg          <= skip_next;
      blocked_sent_reg  <= blocked_sent_next;
      blocked_valid_reg <= blocked_now;
      for (i = 0; i < SLOTS; i = i + 1) begin
        wnd_update_reg[i] <= eng_una_valid && eng_una_session == session_reg[i];
      end
      if (blocked_now) blocked_session_reg <= session_reg[candidate_tag];
      kill_reg <= kill_next;

      // A new slot is younger than every slot that is still live.
      if (beat_arm_new) begin
        for (j = 0; j < SLOTS; j = j + 1) begin
          older_reg[j*SLOTS+{30'd0, tag}] <= state_reg[j] != SLOT_FREE && j[1:0] != tag;
          older_reg[{30'd0, tag}*SLOTS+j] <= 1'b0;
        end
      end

      if (accept && s_strat_op == MST_OP_ARM) order_count_reg <= order_count_reg + 1'b1;

      start_reg         <= start_now;
      start_tag_reg     <= candidate_tag;
      start_session_reg <= session_reg[candidate_tag];
      pending_reg       <= candidate_any && window_ok;
      start_lane4_reg   <= mtx_next_lane4;
      release_reg       <= release_sum != 4'd0;
      release_count_reg <= release_sum;

      busy_reg          <= 64'd0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (state_reg[i] != SLOT_FREE) busy_reg[session_reg[i]] <= 1'b1;
      end
    end
  end

  // STATUS AND EVENT QUEUES
  // Read only by the bound checker, because the ready rule keeps the queues from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire status_overflow;
  wire evt_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  mst_order_report #(
      .INSTR_EN    (INSTR_EN),
      .STATUS_DEPTH(STATUS_DEPTH),
      .EVT_DEPTH   (EVT_DEPTH)
  ) u_report (
      .clk                    (clk),
      .rst                    (rst),
      .outcome                (outcome),
      .outcome_final_valid    (outcome_final_valid),
      .outcome_final_code     (outcome_final_code),
      .order_id               (order_id_vec),
      .session                (session_vec),
      .tmpl                   (tmpl_vec),
      .tag                    (tag),
      .beat_rej_tag           (beat_rej_tag),
      .outcome_beat_protocol  (outcome_beat_protocol),
      .outcome_beat_commit    (outcome_beat_commit),
      .beat_session           (s_strat_session),
      .beat_template          (s_strat_template),
      .order_count            (order_count_reg),
      .arm_event              (arm_event),
      .arming_tag             (arming_tag),
      .arm_commit             (arm_commit_reg),
      .arm_abort              (arm_abort_reg),
      .cycle_count_low        (cycle_count_low),
      .evt_hold               (ins_evt_hold),
      .m_strat_status_valid   (m_strat_status_valid),
      .m_strat_status_tag     (m_strat_status_tag),
      .m_strat_status_order_id(m_strat_status_order_id),
      .m_strat_status_session (m_strat_status_session),
      .m_strat_status_code    (m_strat_status_code),
      .status_count           (status_count),
      .status_overflow        (status_overflow),
      .ord_evt_valid          (ord_evt_valid),
      .ord_evt_kind           (ord_evt_kind),
      .ord_evt_tag            (ord_evt_tag),
      .ord_evt_session        (ord_evt_session),
      .ord_evt_order_id       (ord_evt_order_id),
      .ord_evt_status         (ord_evt_status),
      .ord_evt_template       (ord_evt_template),
      .ord_evt_arm_time       (ord_evt_arm_time),
      .evt_count              (evt_count),
      .evt_overflow           (evt_overflow)
  );

  // THROTTLE
  // The scheduler starts a host frame one edge before its start word leaves, and the frame's
  // token is spent on the start word's edge, so the spend is held for one edge.
  reg  thr_host_spend_reg;
  always @(posedge clk) begin
    if (rst) begin
      thr_host_spend_reg <= 1'b0;
    end else begin
      thr_host_spend_reg <= sch_thr_spend;
    end
  end

  mst_order_throttle #(
      .SESSIONS(MST_SESSIONS)
  ) u_throttle (
      .clk              (clk),
      .rst              (rst),
      .cfg_tick_cycles  (cfg_thr_tick_cycles),
      .cfg_wr_valid     (thr_wr_valid),
      .cfg_wr_session   (thr_wr_session),
      .cfg_wr_sel       (thr_wr_sel),
      .cfg_wr_data      (thr_wr_data),
      .open_valid       (thr_open_valid),
      .open_session     (thr_open_session),
      .rd_session       (thr_rd_session),
      .rd_en            (thr_rd_en),
      .rd_host          (thr_rd_host),
      .rd_burst         (thr_rd_burst),
      .rd_period        (thr_rd_period),
      .rd_tokens        (thr_rd_tokens),
      .chk_valid        (arming_any),
      .chk_tag          (arming_tag),
      .chk_session      (arming_session),
      .chk_throttled    (thr_throttled),
      .chk_take         (thr_chk_take),
      .slot_end         (thr_slot_end),
      .slot_end_sent    (thr_slot_end_sent),
      .slot_session     (session_vec),
      .host_pending     (rtb_host_pending),
      .host_behind      (rtb_host_behind),
      .host_ok          (thr_host_ok),
      .host_take        (sch_thr_take),
      .host_take_session(sch_thr_take_session),
      .host_return      (sch_thr_return),
      .host_spend       (thr_host_spend_reg),
      .host_served      (sch_host_served)
  );

  // OUTPUTS
  assign s_strat_ready = ready;
  assign ord_pending = pending_reg;
  assign ord_start = start_reg;
  assign ord_start_tag = start_tag_reg;
  // A started slot keeps its session until it ends, so in a cycle of ord_start this register
  // equals session_reg[start_tag_reg]. It spares the output the select behind a wide net.
  assign ord_start_session = start_session_reg;
  assign ord_start_tmpl = tmpl_reg[start_tag_reg];
  assign ord_start_len = len_reg[start_tag_reg];
  assign ord_start_psum = psum_reg[start_tag_reg];
  assign ord_start_lane4 = start_lane4_reg;
  assign ord_rsv_release = release_reg;
  assign ord_rsv_release_count = release_count_reg;
  assign ord_busy = busy_reg;
  assign ord_blocked_valid = blocked_valid_reg;
  assign ord_blocked_session = blocked_session_reg;

  // The open leaves without rtb_rsv_ok, which every reader takes from the buffer itself, because
  // the buffer's answer comes too late to pass through order control in the same cycle.
  assign ord_open_req = arming_any && ord_rsv_req;
  assign ord_open_tag = arming_tag;
  assign ord_open_session = arming_session;
  assign ord_open_order_id = order_id_reg[arming_tag];
  assign ord_slot_commit = committed_reg;
  assign ord_slot_kill = kill_reg;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot_out
      assign ord_tmpl_busy[g] = state_reg[g] != SLOT_FREE;
      assign ord_tmpl_index[g*9+:9] = {session_reg[g], tmpl_reg[g]};
    end
  endgenerate

endmodule
