// Transmit scheduler that chooses the next frame class, session and start cycle.
module mst_tx_sched (
    input wire clk,
    input wire rst,

    // CONFIGURATION
    input wire [7:0] cfg_starve_limit,

    // ORDER CONTROL
    input  wire        ord_pending,
    input  wire        ord_start,
    input  wire [63:0] ord_busy,
    input  wire        ord_blocked_valid,
    input  wire [ 5:0] ord_blocked_session,
    output wire        sch_order_ok,

    // SESSION ENGINE
    input wire [511:0] eng_ctrl_req,
    input wire [ 63:0] eng_retx_req,
    input wire         eng_una_valid,   // window update
    input wire [  5:0] eng_una_session,

    // RETRANSMIT BUFFER
    input  wire [63:0] rtb_host_pending,
    output wire [ 5:0] sch_host_session,
    input  wire [10:0] rtb_host_head_len,

    // THROTTLE
    input  wire [63:0] thr_host_ok,
    output wire        sch_thr_take,
    output wire [ 5:0] sch_thr_take_session,
    output wire        sch_thr_return,
    output wire        sch_thr_spend,
    output wire [63:0] sch_host_served,

    // SEQUENCE ACCOUNTING
    output wire [ 5:0] sch_uw_session,
    input  wire [16:0] sqa_uw_bytes,
    input  wire        sqa_uw_idle,

    // MAC TRANSMIT
    input wire mtx_link_ready,
    input wire mtx_next_lane4,

    // FRAME BUILDER
    output reg        sch_prep_stb,
    output reg  [1:0] sch_prep_class,
    output reg  [5:0] sch_prep_session,
    output reg  [2:0] sch_prep_ctrl,
    output reg        sch_prep_arp_reply,
    output reg        sch_prep_rst_reply,
    output reg        sch_prep_cancel,
    output reg        sch_start,
    output reg        sch_start_lane4,
    input  wire       bld_prep_idle,
    input  wire       bld_prep_ready,
    input  wire       bld_prep_drop,
    input  wire       bld_free,
    input  wire       bld_arp_reply_pending,
    input  wire       rsp_pending,
    output wire       sch_rsp_take,
    output reg        sch_blk_valid,
    output reg  [5:0] sch_blk_session,
    input  wire       bld_blk_ready,
    input  wire       bld_txe_valid,
    input  wire [5:0] bld_txe_session,
    input  wire [2:0] bld_txe_kind,
    input  wire [2:0] bld_txe_ctrl
);

  `include "mst_defs.vh"

  localparam integer HOLDOFF_W = 5;
  localparam [HOLDOFF_W-1:0] HOLDOFF_CYCLES = 5'd16;  // engine and buffer time to drop a served request
  localparam integer COUNT_W = 8;
  localparam integer REQUEST_KEY_W = 11;  // class, session, control kind

  // CONTROL REQUESTS ELIGIBLE FOR A PICK
  reg     [511:0] ctrl_wait_reg;  // prepared or sent, request not yet seen to fall
  reg     [511:0] ctrl_wait_next;
  reg     [511:0] ctrl_eligible;
  reg     [ 63:0] ctrl_any;
  reg     [ 63:0] retx_wait_reg;
  reg     [ 63:0] retx_wait_next;
  reg     [ 63:0] host_wait_reg;
  reg     [ 63:0] host_wait_next;

  integer         session_index;

  always @(*) begin
    ctrl_eligible = eng_ctrl_req & ~ctrl_wait_reg;
    for (session_index = 0; session_index < MST_SESSIONS; session_index = session_index + 1) begin
      if (ord_busy[session_index] || rtb_host_pending[session_index]) begin
        ctrl_eligible[session_index*MST_CTRL_KINDS+MST_CTRL_FIN] = 1'b0;
      end
      ctrl_any[session_index] = |ctrl_eligible[session_index*MST_CTRL_KINDS+:MST_CTRL_KINDS];
    end
  end

  wire [63:0] retx_eligible = eng_retx_req & ~retx_wait_reg;
  wire [63:0] host_eligible = rtb_host_pending & ~host_wait_reg;

  // ROUND-ROBIN PICKS
  reg  [ 5:0] ctrl_last_reg;
  reg  [ 5:0] retx_last_reg;
  reg  [ 5:0] host_last_reg;
  wire        ctrl_pick_valid;
  wire [ 5:0] ctrl_pick_index;
  wire        retx_pick_valid;
  wire [ 5:0] retx_pick_index;
  wire        host_pick_valid;
  wire [ 5:0] host_pick_index;

  mst_sched_rr_pick #(
      .N(MST_SESSIONS)
  ) u_ctrl_pick (
      .req       (ctrl_any),
      .last_index(ctrl_last_reg),
      .pick_valid(ctrl_pick_valid),
      .pick_index(ctrl_pick_index)
  );

  mst_sched_rr_pick #(
      .N(MST_SESSIONS)
  ) u_retx_pick (
      .req       (retx_eligible),
      .last_index(retx_last_reg),
      .pick_valid(retx_pick_valid),
      .pick_index(retx_pick_index)
  );

  mst_sched_rr_pick #(
      .N(MST_SESSIONS)
  ) u_host_pick (
      .req       (host_eligible),
      .last_index(host_last_reg),
      .pick_valid(host_pick_valid),
      .pick_index(host_pick_index)
  );

  // Picks are registered, so every candidate below is one cycle old and is checked again
  // against the live request bits before it is prepared.
  reg        ctrl_cand_valid_reg;
  reg  [5:0] ctrl_cand_session_reg;
  reg        retx_cand_valid_reg;
  reg  [5:0] retx_cand_session_reg;
  reg        host_cand_valid_reg;
  reg  [5:0] host_cand_session_reg;

  // CONTROL KIND OF THE CANDIDATE
  wire [7:0] ctrl_cand_bits = ctrl_eligible[ctrl_cand_session_reg*MST_CTRL_KINDS+:MST_CTRL_KINDS];
  reg        ctrl_kind_valid;
  reg  [2:0] ctrl_kind;

  always @(*) begin
    ctrl_kind_valid = ctrl_cand_valid_reg && (ctrl_cand_bits != 8'd0);
    if (ctrl_cand_bits[MST_CTRL_ARP]) ctrl_kind = MST_CTRL_ARP[2:0];
    else if (ctrl_cand_bits[MST_CTRL_RST]) ctrl_kind = MST_CTRL_RST[2:0];
    else if (ctrl_cand_bits[MST_CTRL_SYN]) ctrl_kind = MST_CTRL_SYN[2:0];
    else if (ctrl_cand_bits[MST_CTRL_SYNACK]) ctrl_kind = MST_CTRL_SYNACK[2:0];
    else if (ctrl_cand_bits[MST_CTRL_FIN]) ctrl_kind = MST_CTRL_FIN[2:0];
    else if (ctrl_cand_bits[MST_CTRL_ACK]) ctrl_kind = MST_CTRL_ACK[2:0];
    else if (ctrl_cand_bits[MST_CTRL_PROBE]) ctrl_kind = MST_CTRL_PROBE[2:0];
    else ctrl_kind = MST_CTRL_KEEPALIVE[2:0];
  end

  // PREPARED FRAME
  reg prep_valid_reg;  // issued to the builder and not yet started, cancelled or dropped
  reg [1:0] prep_class_reg;
  reg [5:0] prep_session_reg;
  reg [2:0] prep_ctrl_reg;
  reg prep_arp_reply_reg;
  reg prep_rst_reply_reg;
  wire prep_host = prep_valid_reg && (prep_class_reg == MST_CLASS_HOST);

  // HOST WINDOW CHECK
  // The read ports serve the prepared host segment while one waits, and the candidate otherwise.
  wire [5:0] window_session = prep_host ? prep_session_reg : host_cand_session_reg;
  wire window_fits = {6'd0, rtb_host_head_len} <= sqa_uw_bytes;
  wire host_check = !prep_host && host_cand_valid_reg && rtb_host_pending[host_cand_session_reg];

  // A candidate without a token is passed over like one short of window, but it raises no
  // BLOCKED event, because the persist timer would probe a window that is open.
  wire token_ok = thr_host_ok[host_cand_session_reg];
  wire host_ready = window_fits && token_ok;
  reg host_fit_reg;
  reg [5:0] host_fit_session_reg;
  reg [63:0] host_blocked_reg;  // BLOCKED already raised for this blocking
  reg [63:0] host_blocked_next;

  assign sch_host_session = window_session;
  assign sch_uw_session   = window_session;

  // START CONDITIONS OF THE PREPARED FRAME
  reg still_wanted;

  always @(*) begin
    case (prep_class_reg)
      MST_CLASS_CTRL: begin
        still_wanted = prep_arp_reply_reg || prep_rst_reply_reg ||
            eng_ctrl_req[{prep_session_reg, prep_ctrl_reg}];
        if (prep_ctrl_reg == MST_CTRL_FIN[2:0] && !prep_arp_reply_reg &&
            (ord_busy[prep_session_reg] || rtb_host_pending[prep_session_reg])) begin
          still_wanted = 1'b0;
        end
      end
      MST_CLASS_RETX: still_wanted = eng_retx_req[prep_session_reg];
      default:        still_wanted = rtb_host_pending[prep_session_reg] && window_fits;
    endcase
  end

  // STARVATION GUARD
  reg [COUNT_W-1:0] order_run_reg;  // orders started in a row while a lower class waited
  wire               lower_waiting = prep_valid_reg || bld_arp_reply_pending || rsp_pending ||
      ctrl_cand_valid_reg ||
      retx_cand_valid_reg || host_fit_reg;
  wire guard_trip = (cfg_starve_limit != 8'd0) && (order_run_reg >= cfg_starve_limit);

  // START DECISION
  // The MAC raises ready one cycle before its slot, and both starts are registered from the
  // ready cycle, so the order permission is combinational from registers to reach the slot too.
  wire link_free = mtx_link_ready && bld_free && !ord_start && !sch_start;
  wire prep_startable = prep_valid_reg && bld_prep_ready && still_wanted;
  wire want_other = prep_startable && (!ord_pending || guard_trip);
  wire start_now = want_other && link_free;
  wire cancel_now = prep_valid_reg && bld_prep_ready && !still_wanted && !sch_prep_cancel;
  // A prepared control segment holds the order permission back in the cycle before the builder
  // has it ready, because ord_pending lags a new order candidate by a cycle.
  wire               ctrl_soon = prep_valid_reg && prep_class_reg == MST_CLASS_CTRL && still_wanted &&
      (!ord_pending || guard_trip);
  wire               order_ok_now = link_free && !start_now && !want_other && !ctrl_soon &&
      !(guard_trip && lower_waiting);

  assign sch_order_ok = order_ok_now;

  // PREPARATION CHOICE
  // A new frame is prepared only once the builder has taken in the previous request.
  wire prep_free = bld_prep_idle && !prep_valid_reg && !sch_prep_stb;
  // Reset replies to segments without a connection go after ARP replies and before the control
  // segments of the sessions. Their own limiter keeps them rare.
  wire issue_arp = prep_free && bld_arp_reply_pending;
  wire issue_rsp = prep_free && !issue_arp && rsp_pending;
  wire issue_ctrl = prep_free && !issue_arp && !issue_rsp && ctrl_kind_valid;
  wire               issue_retx = prep_free && !issue_arp && !issue_rsp && !ctrl_kind_valid &&
      retx_cand_valid_reg && retx_eligible[retx_cand_session_reg];
  wire               issue_host = prep_free && !issue_arp && !issue_rsp && !ctrl_kind_valid &&
      !issue_retx && host_fit_reg && host_eligible[host_fit_session_reg] &&
      thr_host_ok[host_fit_session_reg];

  assign sch_rsp_take = issue_rsp;

  // HOST TOKENS
  // The prepared host frame holds a token from its preparation edge to its start, cancel or drop.
  wire prep_host_class = prep_class_reg == MST_CLASS_HOST;
  assign sch_thr_take         = issue_host;
  assign sch_thr_take_session = host_fit_session_reg;
  assign sch_thr_return       = prep_host_class && (cancel_now || prep_valid_reg && bld_prep_drop);
  assign sch_thr_spend        = prep_host_class && start_now;
  assign sch_host_served      = host_wait_reg;

  // HOLDOFF AFTER A SERVED FRAME
  reg [HOLDOFF_W-1:0] holdoff_count_reg;
  reg [1:0] holdoff_class_reg;
  reg [5:0] holdoff_session_reg;
  reg [2:0] holdoff_ctrl_reg;
  reg holdoff_load;
  reg [1:0] holdoff_load_class;
  reg [5:0] holdoff_load_session;
  reg [2:0] holdoff_load_ctrl;

  always @(*) begin
    holdoff_load         = 1'b0;
    holdoff_load_class   = MST_CLASS_CTRL;
    holdoff_load_session = bld_txe_session;
    holdoff_load_ctrl    = bld_txe_ctrl;
    if (bld_txe_valid && bld_txe_kind == MST_TXE_CTRL) begin
      holdoff_load = 1'b1;
    end else if (bld_txe_valid && bld_txe_kind == MST_TXE_RETX) begin
      holdoff_load       = 1'b1;
      holdoff_load_class = MST_CLASS_RETX;
    end else if (bld_txe_valid && bld_txe_kind == MST_TXE_HOST) begin
      holdoff_load       = 1'b1;
      holdoff_load_class = MST_CLASS_HOST;
    end
  end

  wire holdoff_expire = (holdoff_count_reg == {{(HOLDOFF_W - 1) {1'b0}}, 1'b1}) || (holdoff_load &&
      holdoff_count_reg != {HOLDOFF_W{1'b0}});

  // FRAMES STARTED AND NOT YET REPORTED
  // Events come in start order, and at most one more frame starts before the oldest is reported,
  // so a count and the key of the latest start tell whether a newer frame is on the way.
  reg [1:0] flight_count_reg;
  reg [1:0] flight_class_reg;
  reg [5:0] flight_session_reg;
  reg [2:0] flight_ctrl_reg;
  reg flight_reply_reg;  // ARP reply, which serves no request
  wire start_reported = start_now && !prep_rst_reply_reg;  // reset replies have no event

  // Keys are class, session and control kind, and the kind counts for control segments only.
  function same_request;
    input [REQUEST_KEY_W-1:0] key_a;
    input [REQUEST_KEY_W-1:0] key_b;
    begin
      same_request = key_a[REQUEST_KEY_W-1:3] == key_b[REQUEST_KEY_W-1:3] &&
          (key_a[REQUEST_KEY_W-1-:2] != MST_CLASS_CTRL || key_a[2:0] == key_b[2:0]);
    end
  endfunction

  wire [REQUEST_KEY_W-1:0] event_key = {holdoff_load_class, bld_txe_session, bld_txe_ctrl};
  wire [REQUEST_KEY_W-1:0] ctrl_issue_key = {MST_CLASS_CTRL, ctrl_cand_session_reg, ctrl_kind};
  wire [REQUEST_KEY_W-1:0] retx_issue_key = {MST_CLASS_RETX, retx_cand_session_reg, 3'd0};
  wire [REQUEST_KEY_W-1:0] host_issue_key = {MST_CLASS_HOST, host_fit_session_reg, 3'd0};
  wire [REQUEST_KEY_W-1:0] prep_key = {prep_class_reg, prep_session_reg, prep_ctrl_reg};
  wire [REQUEST_KEY_W-1:0] flight_key = {flight_class_reg, flight_session_reg, flight_ctrl_reg};

  // A frame of the reported class and session that was issued after the reported frame owns the
  // mask bit, so the event loads an empty count and leaves the bit to that frame's own event.
  wire newer_ctrl_issue = issue_ctrl && same_request(ctrl_issue_key, event_key);
  wire newer_retx_issue = issue_retx && same_request(retx_issue_key, event_key);
  wire newer_host_issue = issue_host && same_request(host_issue_key, event_key);
  wire prep_serves = prep_valid_reg && !prep_arp_reply_reg && !prep_rst_reply_reg;
  wire newer_prepared = prep_serves && same_request(prep_key, event_key);
  wire flight_newer = flight_count_reg == 2'd2 && !flight_reply_reg;  // started behind the reported
  wire newer_started = flight_newer && same_request(flight_key, event_key);
  wire event_superseded = newer_ctrl_issue || newer_retx_issue || newer_host_issue ||
      newer_prepared || newer_started;

  // A new frame of the held class and session owns the mask bit from its issue on, so the
  // count of the older frame stops there, or its expiry would unmask the new frame in flight.
  wire holdoff_ctrl_match = holdoff_class_reg == MST_CLASS_CTRL &&
      holdoff_session_reg == ctrl_cand_session_reg && holdoff_ctrl_reg == ctrl_kind;
  wire holdoff_retx_match = holdoff_class_reg == MST_CLASS_RETX &&
      holdoff_session_reg == retx_cand_session_reg;
  wire holdoff_host_match = holdoff_class_reg == MST_CLASS_HOST &&
      holdoff_session_reg == host_fit_session_reg;
  wire holdoff_reissue = (issue_ctrl && holdoff_ctrl_match) || (issue_retx && holdoff_retx_match) ||
      (issue_host && holdoff_host_match);

  // WAIT MASKS
  always @(*) begin
    ctrl_wait_next = ctrl_wait_reg & eng_ctrl_req;
    retx_wait_next = retx_wait_reg & eng_retx_req;
    host_wait_next = host_wait_reg & rtb_host_pending;

    if (holdoff_expire) begin
      case (holdoff_class_reg)
        MST_CLASS_CTRL: ctrl_wait_next[{holdoff_session_reg, holdoff_ctrl_reg}] = 1'b0;
        MST_CLASS_RETX: retx_wait_next[holdoff_session_reg] = 1'b0;
        default: host_wait_next[holdoff_session_reg] = 1'b0;
      endcase
    end

    if (cancel_now) begin
      case (prep_class_reg)
        MST_CLASS_CTRL: ctrl_wait_next[{prep_session_reg, prep_ctrl_reg}] = 1'b0;
        MST_CLASS_RETX: retx_wait_next[prep_session_reg] = 1'b0;
        default: host_wait_next[prep_session_reg] = 1'b0;
      endcase
    end

    if (bld_prep_drop && prep_class_reg == MST_CLASS_HOST) begin
      host_wait_next[prep_session_reg] = 1'b0;
    end

    if (issue_ctrl) begin
      ctrl_wait_next[{ctrl_cand_session_reg, ctrl_kind}] = 1'b1;
    end
    if (issue_retx) begin
      retx_wait_next[retx_cand_session_reg] = 1'b1;
    end
    if (issue_host) begin
      host_wait_next[host_fit_session_reg] = 1'b1;
    end
  end

  // BLOCKED EVENTS
  // The engine stops probing at every update that leaves the window nonzero, so a host segment
  // still short of it is reported again after each update of its session. The update is taken
  // one edge late, when the read port already shows it.
  reg         una_valid_reg;
  reg  [ 5:0] una_session_reg;
  reg  [63:0] blocked_pending_reg;
  reg  [63:0] blocked_pending_next;
  wire        blocked_any;
  wire [63:0] blocked_onehot;
  wire [ 5:0] blocked_index;
  wire        blocked_send = bld_blk_ready && !sch_blk_valid && blocked_any;

  mst_prio_enc #(
      .N(MST_SESSIONS)
  ) u_blocked_pick (
      .in    (blocked_pending_reg),
      .valid (blocked_any),
      .onehot(blocked_onehot),
      .index (blocked_index)
  );

  always @(*) begin
    host_blocked_next    = host_blocked_reg & rtb_host_pending;
    blocked_pending_next = blocked_pending_reg;
    if (una_valid_reg) begin
      host_blocked_next[una_session_reg] = 1'b0;
    end
    if (blocked_send) begin
      blocked_pending_next = blocked_pending_next & ~blocked_onehot;
    end
    if (host_check && window_fits) begin
      host_blocked_next[host_cand_session_reg] = 1'b0;
    end
    if (host_check && !window_fits && sqa_uw_idle && !host_blocked_reg[host_cand_session_reg]) begin
      host_blocked_next[host_cand_session_reg]    = 1'b1;
      blocked_pending_next[host_cand_session_reg] = 1'b1;
    end
    if (ord_blocked_valid) begin
      blocked_pending_next[ord_blocked_session] = 1'b1;
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      sch_prep_stb          <= 1'b0;
      sch_prep_class        <= MST_CLASS_CTRL;
      sch_prep_session      <= 6'd0;
      sch_prep_ctrl         <= 3'd0;
      sch_prep_arp_reply    <= 1'b0;
      sch_prep_rst_reply    <= 1'b0;
      sch_prep_cancel       <= 1'b0;
      sch_start             <= 1'b0;
      sch_start_lane4       <= 1'b0;
      sch_blk_valid         <= 1'b0;
      sch_blk_session       <= 6'd0;
      ctrl_wait_reg         <= 512'd0;
      retx_wait_reg         <= 64'd0;
      host_wait_reg         <= 64'd0;
      ctrl_last_reg         <= 6'd63;
      retx_last_reg         <= 6'd63;
      host_last_reg         <= 6'd63;
      ctrl_cand_valid_reg   <= 1'b0;
      ctrl_cand_session_reg <= 6'd0;
      retx_cand_valid_reg   <= 1'b0;
      retx_cand_session_reg <= 6'd0;
      host_cand_valid_reg   <= 1'b0;
      host_cand_session_reg <= 6'd0;
      host_fit_reg          <= 1'b0;
      host_fit_session_reg  <= 6'd0;
      host_blocked_reg      <= 64'd0;
      una_valid_reg         <= 1'b0;
      una_session_reg       <= 6'd0;
      blocked_pending_reg   <= 64'd0;
      prep_valid_reg        <= 1'b0;
      prep_class_reg        <= MST_CLASS_CTRL;
      prep_session_reg      <= 6'd0;
      prep_ctrl_reg         <= 3'd0;
      prep_arp_reply_reg    <= 1'b0;
      prep_rst_reply_reg    <= 1'b0;
      order_run_reg         <= {COUNT_W{1'b0}};
      holdoff_count_reg     <= {HOLDOFF_W{1'b0}};
      holdoff_class_reg     <= MST_CLASS_CTRL;
      holdoff_session_reg   <= 6'd0;
      holdoff_ctrl_reg      <= 3'd0;
      flight_count_reg      <= 2'd0;
      flight_class_reg      <= MST_CLASS_CTRL;
      flight_session_reg    <= 6'd0;
      flight_ctrl_reg       <= 3'd0;
      flight_reply_reg      <= 1'b0;
    end else begin
      // candidates
      ctrl_cand_valid_reg   <= ctrl_pick_valid;
      ctrl_cand_session_reg <= ctrl_pick_index;
      retx_cand_valid_reg   <= retx_pick_valid;
      retx_cand_session_reg <= retx_pick_index;
      if (!host_cand_valid_reg || host_check && !host_ready || issue_host ||
          !rtb_host_pending[host_cand_session_reg]) begin
        host_cand_valid_reg   <= host_pick_valid;
        host_cand_session_reg <= host_pick_index;
        if (host_cand_valid_reg) begin
          host_last_reg <= host_cand_session_reg;
        end
      end
      if (!prep_host) begin
        host_fit_reg         <= host_check && host_ready && !issue_host;
        host_fit_session_reg <= host_cand_session_reg;
      end else begin
        host_fit_reg <= 1'b0;
      end
      host_blocked_reg    <= host_blocked_next;
      una_valid_reg       <= eng_una_valid;
      una_session_reg     <= eng_una_session;
      blocked_pending_reg <= blocked_pending_next;

      // masks
      ctrl_wait_reg       <= ctrl_wait_next;
      retx_wait_reg       <= retx_wait_next;
      host_wait_reg       <= host_wait_next;

      // preparation request
      sch_prep_stb        <= issue_arp || issue_rsp || issue_ctrl || issue_retx || issue_host;
      sch_prep_rst_reply  <= issue_rsp;
      if (issue_arp) begin
        sch_prep_class     <= MST_CLASS_CTRL;
        sch_prep_session   <= 6'd0;
        sch_prep_ctrl      <= MST_CTRL_ARP[2:0];
        sch_prep_arp_reply <= 1'b1;
      end else if (issue_rsp) begin
        sch_prep_class     <= MST_CLASS_CTRL;
        sch_prep_session   <= 6'd0;
        sch_prep_ctrl      <= MST_CTRL_RST[2:0];
        sch_prep_arp_reply <= 1'b0;
      end else if (issue_ctrl) begin
        sch_prep_class     <= MST_CLASS_CTRL;
        sch_prep_session   <= ctrl_cand_session_reg;
        sch_prep_ctrl      <= ctrl_kind;
        sch_prep_arp_reply <= 1'b0;
        ctrl_last_reg      <= ctrl_cand_session_reg;
      end else if (issue_retx) begin
        sch_prep_class     <= MST_CLASS_RETX;
        sch_prep_session   <= retx_cand_session_reg;
        sch_prep_ctrl      <= 3'd0;
        sch_prep_arp_reply <= 1'b0;
        retx_last_reg      <= retx_cand_session_reg;
      end else if (issue_host) begin
        sch_prep_class     <= MST_CLASS_HOST;
        sch_prep_session   <= host_fit_session_reg;
        sch_prep_ctrl      <= 3'd0;
        sch_prep_arp_reply <= 1'b0;
      end

      // own copy of the prepared frame
      if (issue_arp || issue_rsp || issue_ctrl || issue_retx || issue_host) begin
        prep_valid_reg <= 1'b1;
        prep_class_reg     <= issue_ctrl || issue_arp || issue_rsp ? MST_CLASS_CTRL :
            (issue_retx ? MST_CLASS_RETX : MST_CLASS_HOST);
        prep_session_reg   <= issue_arp || issue_rsp ? 6'd0 : (issue_ctrl ? ctrl_cand_session_reg :
            (issue_retx ? retx_cand_session_reg : host_fit_session_reg));
        prep_ctrl_reg <= issue_arp ? MST_CTRL_ARP[2:0] : (issue_rsp ? MST_CTRL_RST[2:0] :
            (issue_ctrl ? ctrl_kind : 3'd0));
        prep_arp_reply_reg <= issue_arp;
        prep_rst_reply_reg <= issue_rsp;
      end else if (start_now || cancel_now || bld_prep_drop) begin
        prep_valid_reg <= 1'b0;
      end

      // own start
      sch_start       <= start_now;
      sch_start_lane4 <= mtx_next_lane4;
      sch_prep_cancel <= cancel_now;

      // starvation count
      if (sch_start) begin
        order_run_reg <= {COUNT_W{1'b0}};
      end else if (ord_start) begin
        if (!lower_waiting) begin
          order_run_reg <= {COUNT_W{1'b0}};
        end else if (order_run_reg != {COUNT_W{1'b1}}) begin
          order_run_reg <= order_run_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end
      end

      // blocked events
      sch_blk_valid <= blocked_send;
      if (blocked_send) begin
        sch_blk_session <= blocked_index;
      end

      // holdoff
      if (holdoff_load) begin
        holdoff_count_reg   <= event_superseded ? {HOLDOFF_W{1'b0}} : HOLDOFF_CYCLES;
        holdoff_class_reg   <= holdoff_load_class;
        holdoff_session_reg <= holdoff_load_session;
        holdoff_ctrl_reg    <= holdoff_load_ctrl;
      end else if (holdoff_reissue) begin
        holdoff_count_reg <= {HOLDOFF_W{1'b0}};
      end else if (holdoff_count_reg != {HOLDOFF_W{1'b0}}) begin
        holdoff_count_reg <= holdoff_count_reg - {{(HOLDOFF_W - 1) {1'b0}}, 1'b1};
      end

      // frames in flight
      if (start_reported && !holdoff_load) begin
        flight_count_reg <= flight_count_reg + 2'd1;
      end else if (holdoff_load && !start_reported) begin
        flight_count_reg <= flight_count_reg - 2'd1;
      end
      if (start_reported) begin
        flight_class_reg   <= prep_class_reg;
        flight_session_reg <= prep_session_reg;
        flight_ctrl_reg    <= prep_ctrl_reg;
        flight_reply_reg   <= prep_arp_reply_reg;
      end
    end
  end

endmodule
