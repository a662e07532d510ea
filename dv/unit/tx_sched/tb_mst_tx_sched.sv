// Unit test of the transmit scheduler with models of its neighbours.
`timescale 1ns / 1ps

module tb_mst_tx_sched;

  `include "mst_defs.vh"

  localparam integer SESSIONS = 64;
  localparam integer WATCHDOG_CYCLES = 300_000;
  localparam integer ENGINE_LATENCY = 3;  // transmit event to request bit cleared
  localparam integer PT_LATENCY = 3;  // last builder word to transmit event

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.28 clk = ~clk;

  integer cycle = 0;
  integer checks = 0;
  integer errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check_eq(input string what, input longint got, input longint expected);
    checks++;
    if (got != expected) fail($sformatf("%s: got %0d expected %0d", what, got, expected));
  endtask

  task automatic check_true(input string what, input bit condition);
    checks++;
    if (!condition) fail(what);
  endtask

  // DUT SIGNALS
  logic [7:0] cfg_starve_limit = 8'd16;
  logic ord_pending = 0;
  logic ord_start = 0;
  logic [63:0] ord_busy = 0;
  logic ord_blocked_valid = 0;
  logic [5:0] ord_blocked_session = 0;
  logic eng_una_valid = 0;
  logic [5:0] eng_una_session = 0;
  wire sch_order_ok;
  logic [511:0] eng_ctrl_req = 0;
  logic [63:0] eng_retx_req = 0;
  wire [63:0] rtb_host_pending;
  wire [5:0] sch_host_session;
  wire [10:0] rtb_host_head_len;
  wire [5:0] sch_uw_session;
  wire [16:0] sqa_uw_bytes;
  wire sqa_uw_idle;
  logic mtx_link_ready = 0;
  logic mtx_next_lane4 = 0;
  wire sch_prep_stb;
  wire [1:0] sch_prep_class;
  wire [5:0] sch_prep_session;
  wire [2:0] sch_prep_ctrl;
  wire sch_prep_arp_reply;
  wire sch_prep_rst_reply;
  wire sch_rsp_take;
  logic rsp_pending = 0;
  wire sch_prep_cancel;
  wire sch_start;
  wire sch_start_lane4;
  wire bld_prep_idle;
  wire bld_prep_ready;
  logic bld_prep_drop = 0;
  wire bld_free;
  logic bld_arp_reply_pending = 0;
  wire sch_blk_valid;
  wire [5:0] sch_blk_session;
  wire bld_blk_ready;
  logic bld_txe_valid = 0;
  logic [5:0] bld_txe_session = 0;
  logic [2:0] bld_txe_kind = 0;
  logic [2:0] bld_txe_ctrl = 0;
  wire [63:0] thr_host_ok;
  wire sch_thr_take;
  wire [5:0] sch_thr_take_session;
  wire sch_thr_return;
  wire sch_thr_spend;
  wire [63:0] sch_host_served;

  mst_tx_sched u_dut (.*);

  // THROTTLE MODEL
  // A throttled session lets a host frame be prepared only while it has a token. The prepared
  // frame holds the token until it starts (spent) or is cancelled or dropped (returned).
  // thr_check stands for an ARM of the session in its check, which holds host preparation back.
  bit thr_on[SESSIONS];
  int thr_tokens[SESSIONS];
  bit thr_check[SESSIONS];
  int thr_takes = 0;
  int thr_returns = 0;
  int thr_spends = 0;
  bit thr_held = 0;
  int thr_held_session = 0;
  bit thr_held_token = 0;

  for (genvar s = 0; s < SESSIONS; s++) begin : g_thr_ok
    assign thr_host_ok[s] = !thr_on[s] || thr_tokens[s] > 0 && !thr_check[s];
  end

  always @(posedge clk) begin
    if (rst) begin
      thr_held = 0;
    end else begin
      if (sch_thr_take) begin
        thr_takes++;
        if (!thr_host_ok[sch_thr_take_session])
          fail($sformatf("host token of session %0d taken where none may be", sch_thr_take_session));
        if (thr_held) fail("second host token held");
        thr_held = 1;
        thr_held_session = sch_thr_take_session;
        thr_held_token = thr_on[sch_thr_take_session];
        if (thr_held_token) thr_tokens[sch_thr_take_session]--;
      end
      if (sch_thr_return || sch_thr_spend) begin
        if (!thr_held) fail("host token returned or spent without a hold");
        if (sch_thr_return && sch_thr_spend) fail("host token returned and spent together");
        if (sch_thr_return) begin
          thr_returns++;
          if (thr_held_token) thr_tokens[thr_held_session]++;
        end else begin
          thr_spends++;
        end
        thr_held = 0;
      end
    end
  end

  // RETRANSMIT BUFFER AND SEQUENCE ACCOUNTING MODELS
  int host_count[SESSIONS];
  logic [10:0] head_len[SESSIONS];
  logic [16:0] usable[SESSIONS];
  logic idle_flight[SESSIONS];

  for (genvar s = 0; s < SESSIONS; s++) begin : g_pending
    assign rtb_host_pending[s] = host_count[s] > 0;
  end
  assign rtb_host_head_len = head_len[sch_host_session];
  assign sqa_uw_bytes = usable[sch_uw_session];
  assign sqa_uw_idle = idle_flight[sch_uw_session];

  // FRAME RECORD
  typedef struct {
    int cls;  // MST_CLASS_*
    int session;
    int ctrl;
    bit arp_reply;
    int cycle;
    int raise;  // raise of the request that the frame serves
  } start_t;

  start_t starts[$];
  start_t preps [$];
  start_t events[$];

  // BUILDER MODEL
  typedef enum int {
    IDLE,
    WAIT,
    READY
  } prep_state_t;
  prep_state_t prep_state = IDLE;
  int prep_wait;
  start_t prep;
  bit drop_enable = 0;
  bit drop_next = 0;  // drop the next host or retransmission lookup
  int drops = 0;
  bit running = 0;
  int remaining = 0;
  start_t run;
  int run_words_min = 7;
  int run_words_max = 12;
  bit blocked_hold = 0;
  logic [5:0] blocked_hold_session;
  start_t txe_q[$];
  int txe_due_q[$];
  int blocked_events[SESSIONS];
  int cancels = 0;
  // The sequence hold of the builder masks ready while a frame of the prepared session runs.
  bit hold_next_edge = 0;
  int hold_count = 0;
  int held_cancels = 0;

  assign bld_prep_idle = prep_state == IDLE;
  assign bld_prep_ready = prep_state == READY && hold_count == 0;
  assign bld_free = !running || remaining == 1;
  assign bld_blk_ready = !blocked_hold;

  task automatic begin_run(start_t f);
    running   <= 1;
    remaining <= $urandom_range(run_words_min, run_words_max) - 1;
    run       <= f;
    starts.push_back(f);
  endtask

  always @(posedge clk) begin
    bld_prep_drop <= 0;
    bld_txe_valid <= 0;
    if (rst) begin
      prep_state   <= IDLE;
      running      <= 0;
      blocked_hold <= 0;
      txe_q.delete();
      txe_due_q.delete();
    end else begin
      // preparation
      case (prep_state)
        IDLE:
        if (sch_prep_stb) begin
          prep.cls       <= sch_prep_class;
          prep.session   <= sch_prep_session;
          prep.ctrl      <= sch_prep_ctrl;
          prep.arp_reply <= sch_prep_arp_reply;
          if (sch_prep_arp_reply) bld_arp_reply_pending <= 0;
          if (sch_prep_class == MST_CLASS_RETX || sch_prep_class == MST_CLASS_HOST) begin
            prep_state <= WAIT;
            prep_wait  <= $urandom_range(1, 8);
          end else begin
            prep_state <= READY;
          end
        end
        WAIT:
        if (prep_wait == 1) begin
          if (drop_next || drop_enable && $urandom_range(0, 9) == 0) begin
            prep_state    <= IDLE;
            bld_prep_drop <= 1;
            drop_next     <= 0;
            drops++;
          end else begin
            prep_state <= READY;
          end
        end else begin
          prep_wait <= prep_wait - 1;
        end
        READY:   if (sch_start || sch_prep_cancel) prep_state <= IDLE;
        default: ;
      endcase
      if (sch_prep_cancel) cancels++;
      if (sch_prep_cancel && hold_count != 0) held_cancels++;
      if (hold_next_edge) begin
        hold_count <= 4;
        hold_next_edge = 0;
      end else if (hold_count != 0) begin
        hold_count <= hold_count - 1;
      end
      if (sch_prep_stb || sch_start || ord_start) checks++;
      if (sch_prep_stb && prep_state != IDLE) fail("preparation while the builder is busy");
      if (sch_start && prep_state != READY) fail("start without a prepared frame");

      // frames
      if (ord_start && sch_start) fail("order and scheduler start together");
      if ((ord_start || sch_start) && !bld_free) fail("start while the builder is busy");
      if (running) begin
        remaining <= remaining - 1;
        if (remaining == 1) begin
          running <= 0;
          txe_q.push_back(run);
          txe_due_q.push_back(cycle + PT_LATENCY);
        end
      end
      if (ord_start) begin
        start_t f;
        f.cls = MST_CLASS_ORDER;
        f.session = 0;
        f.ctrl = 0;
        f.arp_reply = 0;
        f.cycle = cycle;
        begin_run(f);
      end else if (sch_start) begin
        start_t f;
        f = prep;
        f.cycle = cycle;
        f.raise = current_raise(f);
        begin_run(f);
      end
      if (sch_prep_stb) begin
        start_t p;
        p.cls = sch_prep_class;
        p.session = sch_prep_session;
        p.ctrl = sch_prep_ctrl;
        p.arp_reply = sch_prep_arp_reply;
        p.cycle = cycle;
        preps.push_back(p);
      end

      // events
      if (sch_blk_valid) begin
        if (blocked_hold) fail("blocked event while the hold is full");
        blocked_hold         <= 1;
        blocked_hold_session <= sch_blk_session;
      end
      if (txe_due_q.size() > 0 && txe_due_q[0] == cycle) begin
        start_t f;
        void'(txe_due_q.pop_front());
        f = txe_q.pop_front();
        f.cycle = cycle + 1;
        events.push_back(f);
        bld_txe_valid   <= 1;
        bld_txe_session <= f.session;
        bld_txe_ctrl    <= f.arp_reply ? MST_CTRL_ARP : f.ctrl;
        case (f.cls)
          MST_CLASS_ORDER: bld_txe_kind <= MST_TXE_ORDER;
          MST_CLASS_CTRL:  bld_txe_kind <= MST_TXE_CTRL;
          MST_CLASS_RETX:  bld_txe_kind <= MST_TXE_RETX;
          default:         bld_txe_kind <= MST_TXE_HOST;
        endcase
        engine_serve(f);
      end else if (blocked_hold) begin
        blocked_hold    <= 0;
        bld_txe_valid   <= 1;
        bld_txe_session <= blocked_hold_session;
        bld_txe_kind    <= MST_TXE_BLOCKED;
        blocked_events[blocked_hold_session]++;
      end
    end
  end

  // ORDER CONTROL MODEL
  int orders_left = 0;

  always @(posedge clk) begin
    if (rst) begin
      ord_pending <= 0;
      ord_start   <= 0;
    end else begin
      ord_pending <= orders_left > 0;
      ord_start   <= sch_order_ok && orders_left > 0 && !ord_start;
      if (sch_order_ok && orders_left > 0 && !ord_start) orders_left--;
    end
  end

  // MAC MODEL
  // Ready is raised one cycle before the slot, and every start must follow a ready cycle.
  int   gap = 0;
  logic ready_before = 0;
  logic ready_rose_before = 0;
  int   slot_starts = 0;
  int   slot_hits = 0;

  always @(posedge clk) begin
    if (!rst && (ord_start || sch_start)) begin
      check_true("start without ready in the cycle before", ready_before);
      slot_starts++;
      if (ready_rose_before) slot_hits++;
    end
    ready_rose_before <= mtx_link_ready && !ready_before;
    ready_before <= mtx_link_ready;
  end

  always @(posedge clk) begin
    mtx_next_lane4 <= $urandom_range(0, 1);
    if (rst) begin
      mtx_link_ready <= 0;
      gap = 0;
    end else begin
      if (running && remaining == 1) gap = 2;
      else if (gap > 0 && !running) gap--;
      mtx_link_ready <= !running && gap == 0 && !(ord_start || sch_start);
    end
  end

  // ENGINE MODEL
  // A served request bit drops ENGINE_LATENCY cycles after its event, and may come back later.
  // The event clears only the raise of the request that its frame was started for, so a request
  // withdrawn and raised again stays up through the event of the older frame.
  bit served_ctrl[SESSIONS][8];
  bit served_retx[SESSIONS];
  bit served_host[SESSIONS];
  int raise_ctrl[SESSIONS][8];
  int raise_retx[SESSIONS];
  bit repeat_ctrl = 0;
  int clear_due_q[$];
  start_t clear_q[$];

  function automatic int current_raise(start_t f);
    case (f.cls)
      MST_CLASS_CTRL: return f.arp_reply ? 0 : raise_ctrl[f.session][f.ctrl];
      MST_CLASS_RETX: return raise_retx[f.session];
      default:        return 0;
    endcase
  endfunction

  task automatic withdraw_request(input bit retx, input int session, input int kind);
    if (retx) begin
      eng_retx_req[session] = 0;
      served_retx[session]  = 0;
      raise_retx[session]++;
    end else begin
      eng_ctrl_req[session*8+kind] = 0;
      served_ctrl[session][kind]   = 0;
      raise_ctrl[session][kind]++;
    end
  endtask

  task automatic engine_serve(start_t f);
    clear_due_q.push_back(cycle + ENGINE_LATENCY);
    clear_q.push_back(f);
  endtask

  always @(posedge clk) begin
    if (rst) begin
      clear_due_q.delete();
      clear_q.delete();
    end else begin
      while (clear_due_q.size() > 0 && clear_due_q[0] <= cycle) begin
        start_t f;
        void'(clear_due_q.pop_front());
        f = clear_q.pop_front();
        case (f.cls)
          MST_CLASS_CTRL:
          if (!f.arp_reply && f.raise == raise_ctrl[f.session][f.ctrl]) begin
            if (!repeat_ctrl) eng_ctrl_req[f.session*8+f.ctrl] = 0;
            served_ctrl[f.session][f.ctrl] = 0;
          end
          MST_CLASS_RETX:
          if (f.raise == raise_retx[f.session]) begin
            eng_retx_req[f.session] = 0;
            served_retx[f.session]  = 0;
          end
          MST_CLASS_HOST: begin
            host_count[f.session]--;
            served_host[f.session] = 0;
          end
          default: ;
        endcase
      end
    end
  end

  // duplicate detection at every start
  always @(posedge clk) begin
    if (!rst && sch_start) begin
      checks++;
      case (prep.cls)
        MST_CLASS_CTRL:
        if (!prep.arp_reply) begin
          if (served_ctrl[prep.session][prep.ctrl] && !repeat_ctrl)
            fail("control frame sent twice");
          served_ctrl[prep.session][prep.ctrl] = 1;
          if (prep.ctrl == MST_CTRL_FIN && (ord_busy[prep.session] || host_count[prep.session] > 0))
            fail("FIN started while an order or host segment of the session waits");
        end
        MST_CLASS_RETX: begin
          if (served_retx[prep.session]) fail("retransmission sent twice");
          served_retx[prep.session] = 1;
        end
        MST_CLASS_HOST: begin
          if (served_host[prep.session]) fail("host segment sent twice");
          if (head_len[prep.session] > usable[prep.session]) fail("host segment beyond the window");
          served_host[prep.session] = 1;
        end
        default: ;
      endcase
    end
  end

  // HELPERS
  // Stimulus changes on the falling edge, away from the sampling edge.
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic clear_all();
    eng_ctrl_req = 0;
    eng_retx_req = 0;
    ord_busy     = 0;
    orders_left  = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      host_count[s]  = 0;
      head_len[s]    = 100;
      usable[s]      = 17'd65535;
      idle_flight[s] = 0;
    end
  endtask

  task automatic wait_quiet();
    int guard = 0;
    while ((running || prep_state != IDLE || txe_q.size() != 0 || clear_q.size() != 0 ||
            orders_left != 0 || ord_start || sch_start || eng_ctrl_req != 0 || eng_retx_req != 0 ||
            rtb_host_pending != 0 || blocked_hold) && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 20000) begin
      fail("traffic did not drain");
      $display("ctrl %h retx %h host %h running %0d prep %0d orders %0d hold %0d", eng_ctrl_req,
               eng_retx_req, rtb_host_pending, running, prep_state, orders_left, blocked_hold);
      $display("ctrl wait %h host wait %h retx wait %h", u_dut.ctrl_wait_reg, u_dut.host_wait_reg,
               u_dut.retx_wait_reg);
    end
    wait_cycles(20);
  endtask

  function automatic string class_list(int from);
    string text = "";
    for (int i = from; i < starts.size(); i++) text = {text, $sformatf("%0d", starts[i].cls)};
    return text;
  endfunction

  // DIRECTED TESTS
  task automatic test_priority();
    int first = starts.size();
    int last_class = -1;
    cfg_starve_limit = 0;
    // hold the link until every class has work, so the pick order is visible
    force mtx_link_ready = 0;
    orders_left = 12;
    eng_ctrl_req[5*8+MST_CTRL_ACK] = 1;
    eng_ctrl_req[9*8+MST_CTRL_SYN] = 1;
    eng_retx_req[7] = 1;
    eng_retx_req[8] = 1;
    host_count[11] = 1;
    host_count[12] = 1;
    wait_cycles(30);
    release mtx_link_ready;
    wait_quiet();
    for (int i = first; i < starts.size(); i++) begin
      check_true($sformatf("class order %s", class_list(first)), starts[i].cls >= last_class);
      last_class = starts[i].cls;
    end
    check_eq("frames in the priority test", starts.size() - first, 18);
    cfg_starve_limit = 16;
  endtask

  task automatic test_starvation(input int limit, input int orders);
    int first = starts.size();
    int run_length = 0;
    int runs = 0;
    cfg_starve_limit = limit;
    orders_left = orders;
    wait_cycles(5);
    // lower classes keep waiting during the whole order burst
    for (int s = 0; s < 10; s++) eng_ctrl_req[(20+s)*8+MST_CTRL_ACK] = 1;
    for (int s = 0; s < 4; s++) eng_retx_req[30+s] = 1;
    wait_quiet();
    for (int i = first; i < starts.size(); i++) begin
      if (starts[i].cls == MST_CLASS_ORDER) begin
        run_length++;
      end else if (run_length > 0 || runs > 0) begin
        if (limit == 0) begin
          if (run_length > 0)
            check_eq("orders before a lower class with the guard off", run_length, orders);
        end else if (runs == 0) begin
          check_true($sformatf("first run of %0d orders for limit %0d", run_length, limit),
                     run_length >= limit && run_length <= limit + 1);
        end else if (run_length > 0 && i < starts.size() - 1 && orders_remaining_after(i) > 0) begin
          check_eq($sformatf("orders between lower frames, limit %0d", limit), run_length, limit);
        end
        runs++;
        run_length = 0;
      end
    end
    check_true("starvation test saw lower frames", runs > 0);
    cfg_starve_limit = 16;
  endtask

  function automatic int orders_remaining_after(int index);
    int count = 0;
    for (int i = index; i < starts.size(); i++) if (starts[i].cls == MST_CLASS_ORDER) count++;
    return count;
  endfunction

  task automatic test_fin_hold();
    int first = starts.size();
    int fin_at = -1;
    ord_busy[14] = 1;
    eng_ctrl_req[14*8+MST_CTRL_FIN] = 1;
    wait_cycles(200);
    check_eq("FIN held while an order is open", starts.size() - first, 0);
    // a pending host segment that the window refuses also holds the FIN
    head_len[14] = 1000;
    usable[14] = 10;
    host_count[14] = 1;
    ord_busy[14] = 0;
    wait_cycles(200);
    check_eq("FIN held while a host segment waits", starts.size() - first, 0);
    usable[14] = 5000;
    wait_quiet();
    for (int i = first; i < starts.size(); i++) begin
      if (starts[i].cls == MST_CLASS_CTRL && starts[i].ctrl == MST_CTRL_FIN) fin_at = i;
    end
    check_eq("frames after the FIN hold", starts.size() - first, 2);
    check_eq("FIN after the host segment", fin_at, first + 1);
    head_len[14] = 100;
    usable[14]   = 65535;
  endtask

  // A FIN is prepared and an order opens on the session before it starts.
  task automatic test_fin_cancel();
    int first = starts.size();
    int cancels_before = cancels;
    force mtx_link_ready = 0;
    eng_ctrl_req[15*8+MST_CTRL_FIN] = 1;
    wait_cycles(10);
    check_eq("FIN prepared", prep_state, READY);
    ord_busy[15] = 1;
    release mtx_link_ready;
    wait_cycles(50);
    check_eq("FIN cancelled", cancels - cancels_before, 1);
    check_eq("no FIN while an order is open", starts.size() - first, 0);
    ord_busy[15] = 0;
    wait_quiet();
    check_eq("FIN sent after the order", starts.size() - first, 1);
  endtask

  // The engine withdraws a prepared ACK in a cycle in which the builder is ready, and the edge
  // that registers the cancel raises the builder's sequence hold, as an order frame of the
  // session that starts on that edge does. The cancel must still empty the builder.
  task automatic test_cancel_under_hold();
    int first = starts.size();
    int cancels_before = cancels;
    int held_before = held_cancels;
    force mtx_link_ready = 0;
    eng_ctrl_req[17*8+MST_CTRL_ACK] = 1;
    wait_cycles(10);
    check_eq("ACK prepared", prep_state, READY);
    check_eq("ACK ready before the cancel", bld_prep_ready, 1);
    withdraw_request(0, 17, MST_CTRL_ACK);
    hold_next_edge = 1;
    wait_cycles(1);
    check_eq("cancel in the first cycle of the hold", sch_prep_cancel && !bld_prep_ready, 1);
    release mtx_link_ready;
    wait_cycles(20);
    check_eq("ACK cancelled", cancels - cancels_before, 1);
    check_eq("cancel seen under the hold", held_cancels - held_before, 1);
    check_eq("builder empty after the cancel", prep_state, IDLE);
    check_eq("no ACK after the withdrawal", starts.size() - first, 0);
    eng_ctrl_req[17*8+MST_CTRL_ACK] = 1;
    wait_quiet();
    check_eq("ACK sent once raised again", starts.size() - first, 1);
  endtask

  task automatic test_blocked();
    int blocked_before = blocked_events[21];
    int first = starts.size();
    head_len[21] = 800;
    usable[21] = 100;
    idle_flight[21] = 1;
    host_count[21] = 1;
    wait_cycles(300);
    check_eq("one BLOCKED per blocking", blocked_events[21] - blocked_before, 1);
    check_eq("no host frame into a closed window", starts.size() - first, 0);
    usable[21] = 800;
    wait_cycles(100);
    check_eq("host frame once the window opens", starts.size() - first, 1);
    host_count[21] = 1;
    usable[21] = 0;
    wait_cycles(300);
    check_eq("a new blocking raises BLOCKED again", blocked_events[21] - blocked_before, 2);
    // with data in flight the persist timer is not needed
    idle_flight[21] = 0;
    host_count[22] = 1;
    head_len[22] = 900;
    usable[22] = 0;
    idle_flight[22] = 0;
    wait_cycles(300);
    check_eq("no BLOCKED with data in flight", blocked_events[22], 0);
    usable[21] = 2000;
    usable[22] = 2000;
    wait_quiet();
    // order control reports its own blocking
    ord_blocked_valid   <= 1;
    ord_blocked_session <= 33;
    @(negedge clk);
    ord_blocked_valid <= 0;
    wait_cycles(10);
    check_eq("order BLOCKED forwarded", blocked_events[33], 1);
    head_len[21] = 100;
    head_len[22] = 100;
  endtask

  // The engine's window update of a session, then the usable window that the read port shows
  // from the next cycle on.
  int window_updates[SESSIONS];

  task automatic window_update(input int session, input int bytes);
    eng_una_valid   <= 1;
    eng_una_session <= 6'(session);
    window_updates[session]++;
    @(negedge clk);
    eng_una_valid   <= 0;
    usable[session] = 17'(bytes);
  endtask

  // The persist timer stops at every ACK that leaves the window nonzero, also one that answers a
  // probe with the same window. A host segment still short of the window must be reported again
  // after each such update, and never without one.
  task automatic test_blocked_short_window();
    int session = 23;
    int blocked_before = blocked_events[23];
    int first = starts.size();
    wait_quiet();
    head_len[session] = 100;
    usable[session] = 0;
    idle_flight[session] = 1;
    host_count[session] = 1;
    wait_cycles(300);
    check_eq("zero window: BLOCKED once", blocked_events[session] - blocked_before, 1);

    window_update(session, 50);
    wait_cycles(300);
    check_eq("zero to short window raises BLOCKED again", blocked_events[session] - blocked_before, 2);

    window_update(session, 50);
    wait_cycles(300);
    check_eq("probe answered with the same short window raises BLOCKED again",
             blocked_events[session] - blocked_before, 3);

    window_update(session, 99);
    wait_cycles(300);
    check_eq("a wider window still short raises BLOCKED again",
             blocked_events[session] - blocked_before, 4);

    wait_cycles(2000);
    check_eq("no BLOCKED without a window update", blocked_events[session] - blocked_before, 4);
    window_update(24, 50);
    wait_cycles(300);
    check_eq("no BLOCKED at another session's update", blocked_events[session] - blocked_before, 4);

    // a burst of updates on every second edge raises no more events than updates
    for (int n = 0; n < 20; n++) begin
      window_update(session, 50 + n);
      @(negedge clk);
    end
    wait_cycles(300);
    check_true("BLOCKED events of an update burst bounded by the updates",
               blocked_events[session] - blocked_before <= 4 + 20);
    check_true("BLOCKED again after an update burst", blocked_events[session] - blocked_before > 4);
    blocked_before = blocked_events[session];

    idle_flight[session] = 0;
    window_update(session, 60);
    wait_cycles(300);
    check_eq("no BLOCKED at an update with data in flight", blocked_events[session] - blocked_before, 0);
    check_eq("no host frame into a short window", starts.size() - first, 0);

    // the ACK that ends the flight opens the window
    window_update(session, 100);
    idle_flight[session] = 1;
    wait_cycles(300);
    check_eq("no BLOCKED when the update opens the window", blocked_events[session] - blocked_before, 0);
    check_eq("host frame once the window fits", host_starts(session, first), 1);
    usable[session] = 2000;
    idle_flight[session] = 0;
    wait_quiet();
  endtask

  function automatic int host_starts(int session, int from);
    int count = 0;
    for (int i = from; i < starts.size(); i++) begin
      if (starts[i].cls == MST_CLASS_HOST && starts[i].session == session) count++;
    end
    return count;
  endfunction

  function automatic int host_preps(int session, int from);
    int count = 0;
    for (int i = from; i < preps.size(); i++) begin
      if (preps[i].cls == MST_CLASS_HOST && preps[i].session == session) count++;
    end
    return count;
  endfunction

  // A host segment of a throttled session waits for a token with its window open and nothing in
  // flight. It is never prepared and raises no BLOCKED event until a token comes, and each of its
  // frames takes one token, which a cancel or a drop hands back and a start spends.
  task automatic test_host_token();
    int session = 50;
    int first_start;
    int first_prep;
    int takes_before = thr_takes;
    int returns_before = thr_returns;
    int spends_before = thr_spends;
    int blocked_before = blocked_events[50];
    int cancels_before = cancels;
    wait_quiet();
    first_start = starts.size();
    first_prep = preps.size();
    thr_on[session] = 1;
    thr_tokens[session] = 0;
    head_len[session] = 100;
    usable[session] = 65535;
    idle_flight[session] = 1;
    // another session's host segment goes past the waiting one
    host_count[session] = 1;
    host_count[51] = 1;
    wait_cycles(400);
    check_eq("no host frame without a token", host_preps(session, first_prep), 0);
    check_eq("host frame of an unthrottled session passes the waiting one",
             host_starts(51, first_start), 1);
    check_eq("no BLOCKED for a token wait", blocked_events[session] - blocked_before, 0);
    check_eq("no token taken while none is free", thr_takes - takes_before, 1);
    check_eq("the unthrottled frame's take took no token", thr_tokens[session], 0);

    // a token arrives, the frame takes and spends it
    thr_tokens[session] = 1;
    wait_cycles(100);
    check_eq("host frame once a token is free", host_starts(session, first_start), 1);
    check_eq("tokens after the first frame", thr_tokens[session], 0);
    check_eq("takes after the first frame", thr_takes - takes_before, 2);
    check_eq("spends after the first frame", thr_spends - spends_before, 2);
    wait_quiet();

    // a prepared frame cancelled by a closing window returns its token
    force mtx_link_ready = 0;
    thr_tokens[session] = 1;
    host_count[session] = 1;
    while (prep_state != READY) @(negedge clk);
    check_eq("token held by the prepared frame", thr_tokens[session], 0);
    usable[session] = 10;
    release mtx_link_ready;
    wait_cycles(60);
    check_eq("prepared host frame cancelled", cancels - cancels_before, 1);
    check_eq("cancelled frame returned its token", thr_returns - returns_before, 1);
    check_eq("tokens after the cancel", thr_tokens[session], 1);
    check_eq("a short window still raises BLOCKED", blocked_events[session] - blocked_before, 1);
    usable[session] = 65535;
    wait_quiet();
    check_eq("frame after the cancel spent the token", thr_tokens[session], 0);
    check_eq("host frames after the cancel", host_starts(session, first_start), 2);

    // ARM checks of the session on every second edge: a frame found ready at its candidate
    // check meets one at its preparation, where it must wait
    thr_tokens[session] = 1;
    host_count[session] = 1;
    for (int n = 0; n < 80; n++) begin
      thr_check[session] = n % 2;
      @(negedge clk);
    end
    thr_check[session] = 0;
    wait_quiet();
    check_eq("host frames after the ARM checks", host_starts(session, first_start), 3);

    // a dropped lookup returns its token, and the segment waits for the next one
    thr_tokens[session] = 0;
    host_count[session] = 1;
    drop_next = 1;
    wait_cycles(100);
    check_eq("no host frame prepared before the token", drop_next, 1);
    thr_tokens[session] = 1;
    while (drop_next) @(negedge clk);
    wait_cycles(2);
    check_eq("dropped lookup returned its token", thr_returns - returns_before, 2);
    wait_quiet();
    check_eq("host frames after the drop", host_starts(session, first_start), 4);
    check_eq("tokens after the drop", thr_tokens[session], 0);
    check_eq("takes of the token test", thr_takes - takes_before, 7);
    check_eq("spends of the token test", thr_spends - spends_before, 5);
    check_eq("no BLOCKED but the short window's", blocked_events[session] - blocked_before, 1);
    thr_on[session] = 0;
    idle_flight[session] = 0;
  endtask

  task automatic test_round_robin();
    int first = starts.size();
    int count[3] = '{0, 0, 0};
    int sessions[3] = '{5, 20, 40};
    repeat_ctrl = 1;
    for (int i = 0; i < 3; i++) eng_ctrl_req[sessions[i]*8+MST_CTRL_ACK] = 1;
    while (starts.size() - first < 30) @(negedge clk);
    for (int i = 0; i < 3; i++) eng_ctrl_req[sessions[i]*8+MST_CTRL_ACK] = 0;
    repeat_ctrl = 0;
    wait_quiet();
    for (int i = first; i < first + 30; i++) begin
      for (int k = 0; k < 3; k++) if (starts[i].session == sessions[k]) count[k]++;
    end
    for (int k = 0; k < 3; k++) begin
      check_true($sformatf("round robin share of session %0d is %0d of 30", sessions[k], count[k]),
                 count[k] >= 9 && count[k] <= 11);
    end
  endtask

  int latency_ctrl = 0;
  int latency_order = 0;

  task automatic test_latency();
    int first;
    int t0;
    wait_quiet();
    first = starts.size();
    eng_ctrl_req[2*8+MST_CTRL_ACK] = 1;
    t0 = cycle;
    while (starts.size() == first) @(negedge clk);
    latency_ctrl = starts[first].cycle - t0;
    wait_quiet();
    first = starts.size();
    orders_left = 1;
    t0 = cycle;
    while (starts.size() == first) @(negedge clk);
    latency_order = starts[first].cycle - t0;
    wait_quiet();
  endtask

  // Orders and control frames that wait for the link take the first slot that ready announces.
  task automatic test_slot();
    int starts_before;
    int hits_before;
    wait_quiet();
    force mtx_link_ready = 0;
    orders_left = 30;
    for (int s = 0; s < 6; s++) eng_ctrl_req[(40+s)*8+MST_CTRL_ACK] = 1;
    cfg_starve_limit = 3;
    wait_cycles(20);
    starts_before = slot_starts;
    hits_before   = slot_hits;
    release mtx_link_ready;
    wait_quiet();
    check_eq("frames started in the slot test", slot_starts - starts_before, 36);
    check_eq("starts in the first announced slot", slot_hits - hits_before, 36);
    cfg_starve_limit = 16;
  endtask

  task automatic test_arp_reply();
    int first = starts.size();
    bld_arp_reply_pending <= 1;
    eng_ctrl_req[3*8+MST_CTRL_ACK] = 1;
    wait_quiet();
    check_eq("ARP reply and ACK sent", starts.size() - first, 2);
    check_eq("ARP reply first among control frames", starts[first].arp_reply, 1);
  endtask

  // A session's next host segment is queued just after the served one's pending flag falls,
  // inside the served frame's holdoff, and its frame outlasts that holdoff.
  task automatic test_host_requeue();
    int first;
    wait_quiet();
    first = starts.size();
    run_words_min = 24;
    run_words_max = 24;
    host_count[17] = 1;
    while (starts.size() == first) @(negedge clk);
    while (host_count[17] != 0) @(negedge clk);
    wait_cycles(2);
    host_count[17] = 1;
    @(negedge clk);
    wait_quiet();
    check_eq("host frames with a segment queued in the holdoff", starts.size() - first, 2);
    run_words_min = 7;
    run_words_max = 12;
  endtask

  // A request is withdrawn while its frame is sent and raised again before that frame's event.
  // The second raise gets one frame, prepared before the first frame's event, and that frame
  // must stay masked until its own event, however long it runs.
  task automatic test_requeue_before_event(input bit retx, input int session, input int kind);
    int first_start;
    int first_prep;
    int first_event;
    int frames = 0;
    int prepared = 0;
    int second_prep = -1;
    int first_frame_event = -1;
    string name;
    int cls = retx ? MST_CLASS_RETX : MST_CLASS_CTRL;
    int ctrl = retx ? 0 : kind;

    if (retx) name = $sformatf("retransmission of session %0d", session);
    else name = $sformatf("control kind %0d of session %0d", kind, session);
    wait_quiet();
    first_start = starts.size();
    first_prep = preps.size();
    first_event = events.size();
    run_words_min = 40;
    run_words_max = 40;
    if (retx) eng_retx_req[session] = 1;
    else eng_ctrl_req[session*8+kind] = 1;
    while (starts.size() == first_start) @(negedge clk);
    wait_cycles(2);
    withdraw_request(retx, session, kind);
    wait_cycles(3);
    check_true({name, ": raised again while its first frame is sent"},
               running && events.size() == first_event);
    if (retx) eng_retx_req[session] = 1;
    else eng_ctrl_req[session*8+kind] = 1;
    wait_quiet();

    for (int i = first_start; i < starts.size(); i++) begin
      if (starts[i].cls == cls && starts[i].session == session && starts[i].ctrl == ctrl) frames++;
    end
    for (int i = first_prep; i < preps.size(); i++) begin
      if (preps[i].cls == cls && preps[i].session == session && preps[i].ctrl == ctrl) begin
        prepared++;
        if (prepared == 2) second_prep = preps[i].cycle;
      end
    end
    for (int i = first_event; i < events.size(); i++) begin
      if (first_frame_event < 0 && events[i].cls == cls && events[i].session == session)
        first_frame_event = events[i].cycle;
    end
    check_eq({name, ": frames started"}, frames, 2);
    check_eq({name, ": frames prepared"}, prepared, 2);
    check_eq({name, ": frames started in all"}, starts.size() - first_start, frames);
    check_true({name, ": second frame prepared before the first frame's event"},
               second_prep >= 0 && second_prep < first_frame_event);
    run_words_min = 7;
    run_words_max = 12;
  endtask

  // The same case with the second raise swept across the first frame's event and the link held
  // until that event, so the event meets the second frame prepared, being issued or not yet raised.
  task automatic test_requeue_sweep(input bit retx, input int session, input int kind);
    int cls = retx ? MST_CLASS_RETX : MST_CLASS_CTRL;
    int ctrl = retx ? 0 : kind;
    string name;

    if (retx) name = $sformatf("retransmission of session %0d", session);
    else name = $sformatf("control kind %0d of session %0d", kind, session);
    run_words_min = 40;
    run_words_max = 40;
    for (int delay = 36; delay <= 52; delay++) begin
      int first_start;
      int first_prep;
      int first_event;
      int frames = 0;
      int prepared = 0;
      string label;

      wait_quiet();
      first_start = starts.size();
      first_prep  = preps.size();
      first_event = events.size();
      if (retx) eng_retx_req[session] = 1;
      else eng_ctrl_req[session*8+kind] = 1;
      while (starts.size() == first_start) @(negedge clk);
      force mtx_link_ready = 0;
      wait_cycles(2);
      withdraw_request(retx, session, kind);
      fork
        begin
          wait_cycles(delay - 2);
          if (retx) eng_retx_req[session] = 1;
          else eng_ctrl_req[session*8+kind] = 1;
        end
        begin
          while (events.size() == first_event) @(negedge clk);
          wait_cycles(2);
          release mtx_link_ready;
        end
      join
      wait_quiet();

      for (int i = first_start; i < starts.size(); i++) begin
        if (starts[i].cls == cls && starts[i].session == session && starts[i].ctrl == ctrl)
          frames++;
      end
      for (int i = first_prep; i < preps.size(); i++) begin
        if (preps[i].cls == cls && preps[i].session == session && preps[i].ctrl == ctrl) prepared++;
      end
      label = $sformatf("%s, raised again %0d edges after its start", name, delay);
      check_eq({label, ": frames started"}, frames, 2);
      check_eq({label, ": frames prepared"}, prepared, 2);
      check_eq({label, ": frames started in all"}, starts.size() - first_start, frames);
    end
    run_words_min = 7;
    run_words_max = 12;
  endtask

  task automatic random_traffic(input int cycles);
    drop_enable = 1;
    repeat (cycles) begin
      @(negedge clk);
      if ($urandom_range(0, 200) == 0) orders_left += $urandom_range(1, 20);
      if ($urandom_range(0, 60) == 0) begin
        int s = $urandom_range(0, SESSIONS - 1);
        int k = $urandom_range(0, 6);
        if (!served_ctrl[s][k]) eng_ctrl_req[s*8+k] = 1;
      end
      if ($urandom_range(0, 100) == 0) begin
        int s = $urandom_range(0, SESSIONS - 1);
        if (!served_retx[s]) eng_retx_req[s] = 1;
      end
      if ($urandom_range(0, 80) == 0) begin
        int s = $urandom_range(0, SESSIONS - 1);
        host_count[s] += 1;
        head_len[s] = $urandom_range(1, 1460);
        usable[s] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 1000) : 65535;
        idle_flight[s] = $urandom_range(0, 1);
      end
      if ($urandom_range(0, 50) == 0) begin
        int s = $urandom_range(0, SESSIONS - 1);
        ord_busy[s] = !ord_busy[s];
      end
      if ($urandom_range(0, 200) == 0) begin
        for (int s = 0; s < SESSIONS; s++) usable[s] = 65535;
      end
      // throttles on the top eight sessions, with tokens handed out now and then
      if ($urandom_range(0, 150) == 0) begin
        int s = $urandom_range(56, 63);
        thr_on[s] = !thr_on[s];
      end
      if ($urandom_range(0, 40) == 0) thr_tokens[$urandom_range(56, 63)]++;
      for (int s = 56; s < 64; s++) thr_check[s] = $urandom_range(0, 2) == 0;
    end
    for (int s = 56; s < 64; s++) thr_check[s] = 0;
    drop_enable = 0;
    for (int s = 0; s < SESSIONS; s++) thr_on[s] = 0;
    ord_busy = 0;
    for (int s = 0; s < SESSIONS; s++) usable[s] = 65535;
    // retransmissions that the buffer dropped stay masked until the engine drops the request
    wait_cycles(500);
    eng_retx_req = 0;
    for (int s = 0; s < SESSIONS; s++) served_retx[s] = 0;
    wait_quiet();
  endtask

  task automatic test_reset();
    int first;
    fork
      random_traffic(100_000);
      wait_cycles($urandom_range(300, 600));
    join_any
    disable fork;
    rst <= 1;
    wait_cycles(3);
    check_eq("no order permission in reset", sch_order_ok, 0);
    check_eq("no start in reset", sch_start, 0);
    check_eq("no preparation in reset", sch_prep_stb, 0);
    clear_all();
    for (int s = 0; s < SESSIONS; s++) begin
      served_retx[s] = 0;
      served_host[s] = 0;
      for (int k = 0; k < 8; k++) served_ctrl[s][k] = 0;
    end
    drop_enable = 0;
    // a request is present on the first cycle after reset
    eng_ctrl_req[44*8+MST_CTRL_RST] = 1;
    first = starts.size();
    rst <= 0;
    wait_quiet();
    check_eq("request after reset served", starts.size() - first, 1);
  endtask

  task automatic finish_test(input string name);
    if (errors == 0) $display("PASS %s: %0d checks", name, checks);
    else $fatal(1, "FAIL %s: %0d errors in %0d checks", name, errors, checks);
    $finish;
  endtask

  // MAIN SEQUENCE
  initial begin
    clear_all();
    wait_cycles(4);
    rst <= 0;
    wait_cycles(4);

    if ($test$plusargs("REQUEUE_BEFORE_EVENT")) begin
      test_requeue_before_event(1, 26, 0);
      test_requeue_before_event(0, 27, MST_CTRL_ACK);
      test_requeue_sweep(1, 26, 0);
      test_requeue_sweep(0, 27, MST_CTRL_ACK);
      finish_test("tb_mst_tx_sched requeue before the event");
    end

    test_latency();
    $display("%0d: latency done, %0d frames so far", cycle, starts.size());
    test_priority();
    $display("%0d: priority done, %0d frames so far", cycle, starts.size());
    test_starvation(16, 60);
    $display("%0d: starvation 16, 60 done, %0d frames so far", cycle, starts.size());
    test_starvation(4, 40);
    $display("%0d: starvation 4, 40 done, %0d frames so far", cycle, starts.size());
    test_starvation(0, 40);
    $display("%0d: starvation 0, 40 done, %0d frames so far", cycle, starts.size());
    test_fin_hold();
    $display("%0d: fin hold done, %0d frames so far", cycle, starts.size());
    test_fin_cancel();
    $display("%0d: fin cancel done, %0d frames so far", cycle, starts.size());
    test_cancel_under_hold();
    $display("%0d: cancel under the hold done, %0d frames so far", cycle, starts.size());
    test_blocked();
    $display("%0d: blocked done, %0d frames so far", cycle, starts.size());
    test_blocked_short_window();
    $display("%0d: blocked short window done, %0d frames so far", cycle, starts.size());
    test_round_robin();
    $display("%0d: round robin done, %0d frames so far", cycle, starts.size());
    test_arp_reply();
    $display("%0d: arp reply done, %0d frames so far", cycle, starts.size());
    test_slot();
    $display("%0d: slot test done, %0d frames so far", cycle, starts.size());
    test_host_requeue();
    $display("%0d: host requeue done, %0d frames so far", cycle, starts.size());
    test_host_token();
    $display("%0d: host token done, %0d frames so far", cycle, starts.size());
    random_traffic(20_000);
    $display("%0d: random traffic 20_000 done, %0d frames so far", cycle, starts.size());
    test_reset();
    $display("%0d: reset done, %0d frames so far", cycle, starts.size());
    random_traffic(10_000);
    $display("%0d: random traffic 10_000 done, %0d frames so far", cycle, starts.size());

    $display("frames started %0d, descriptor drops %0d, cancels %0d", starts.size(), drops,
             cancels);
    $display("host tokens taken %0d, returned %0d, spent %0d", thr_takes, thr_returns, thr_spends);
    check_true("host tokens taken in the random traffic", thr_takes > 10 && thr_returns > 0);
    $display("control request to scheduler start: %0d cycles, order pending to start: %0d cycles",
             latency_ctrl, latency_order);
    finish_test("tb_mst_tx_sched");
  end

endmodule
