`timescale 1ns / 1ps

module tb_mst_order_throttle;

  localparam real CLK_HALF = 1.28;
  localparam int SESSIONS = 64;
  localparam int SW = 6;
  localparam int SLOTS = 4;
  localparam int RANDOM_CYCLES = 120_000;

  localparam bit [1:0] SEL_EN = 2'd0;
  localparam bit [1:0] SEL_BURST = 2'd1;
  localparam bit [1:0] SEL_PERIOD = 2'd2;
  localparam bit [1:0] SEL_HOST = 2'd3;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #(CLK_HALF) clk = ~clk;

  // DUT PORTS
  logic [15:0] cfg_tick_cycles = 16'd64;
  logic cfg_wr_valid = 1'b0;
  logic [SW-1:0] cfg_wr_session = '0;
  logic [1:0] cfg_wr_sel = 2'd0;
  logic [15:0] cfg_wr_data = 16'd0;
  logic open_valid = 1'b0;
  logic [SW-1:0] open_session = '0;
  logic [SW-1:0] rd_session = '0;
  logic rd_en;
  logic rd_host;
  logic [9:0] rd_burst;
  logic [15:0] rd_period;
  logic [9:0] rd_tokens;
  logic chk_valid = 1'b0;
  logic [1:0] chk_tag = 2'd0;
  logic [SW-1:0] chk_session = '0;
  logic chk_throttled;
  logic chk_take = 1'b0;
  logic [3:0] slot_end = 4'd0;
  logic [3:0] slot_end_sent = 4'd0;
  logic [4*SW-1:0] slot_session = '0;
  logic [SESSIONS-1:0] host_pending = '0;
  logic [SESSIONS-1:0] host_behind = '0;
  logic [SESSIONS-1:0] host_served = '0;
  logic [SESSIONS-1:0] host_ok;
  logic host_take = 1'b0;
  logic [SW-1:0] host_take_session = '0;
  logic host_return = 1'b0;
  logic host_spend = 1'b0;

  mst_order_throttle #(
      .SESSIONS(SESSIONS)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .cfg_tick_cycles  (cfg_tick_cycles),
      .cfg_wr_valid     (cfg_wr_valid),
      .cfg_wr_session   (cfg_wr_session),
      .cfg_wr_sel       (cfg_wr_sel),
      .cfg_wr_data      (cfg_wr_data),
      .open_valid       (open_valid),
      .open_session     (open_session),
      .rd_session       (rd_session),
      .rd_en            (rd_en),
      .rd_host          (rd_host),
      .rd_burst         (rd_burst),
      .rd_period        (rd_period),
      .rd_tokens        (rd_tokens),
      .chk_valid        (chk_valid),
      .chk_tag          (chk_tag),
      .chk_session      (chk_session),
      .chk_throttled    (chk_throttled),
      .chk_take         (chk_take),
      .slot_end         (slot_end),
      .slot_end_sent    (slot_end_sent),
      .slot_session     (slot_session),
      .host_pending     (host_pending),
      .host_behind      (host_behind),
      .host_ok          (host_ok),
      .host_take        (host_take),
      .host_take_session(host_take_session),
      .host_return      (host_return),
      .host_spend       (host_spend),
      .host_served      (host_served)
  );

  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%0t: %s", $time, what);
    end
  endtask

  // REFERENCE MODEL
  // Written from the specification's token rules. F is the free count that the ARM check sees,
  // so a take lowers it on its own edge. An order's token is spent or returned on the edge after
  // its end, and its hold counts until then.
  bit en[SESSIONS];
  bit host_en[SESSIONS];
  int burst[SESSIONS];
  int period[SESSIONS];
  int free_count[SESSIONS];
  int countdown[SESSIONS];
  bit credit[SESSIONS];
  bit phase[SESSIONS];
  bit slot_held[SLOTS];
  int slot_owner[SLOTS];
  bit end_due[SLOTS];  // ended on the last edge
  bit end_due_sent[SLOTS];
  bit host_held;
  int host_owner;
  int tick_count;
  longint edge_index;
  longint tick_edge;
  bit ticked;

  // events seen, for the closing check
  int n_throttled, n_takes, n_returns, n_spends, n_multi_return, n_four_returns;
  int n_refills, n_refills_lost, n_refill_credit, n_host_credit, n_host_free, n_host_return;
  int n_loads, n_clamps, n_over_drops, n_period_on_visit, n_meet, n_host_wait_chk;

  function automatic int holds_of(int s);
    int count = 0;
    for (int i = 0; i < SLOTS; i++) if (slot_held[i] && slot_owner[i] == s) count++;
    if (host_held && host_owner == s) count++;
    return count;
  endfunction

  function automatic int level_of(int s);
    return free_count[s] + credit[s] + holds_of(s);
  endfunction

  function automatic bit model_throttled(int s);
    return en[s] && free_count[s] == 0;
  endfunction

  // A host segment is queued and not prepared where the buffer shows one behind its head, or
  // shows its head and the scheduler does not serve it.
  function automatic bit host_queued(int s);
    return (host_pending[s] && !host_served[s]) || host_behind[s];
  endfunction

  function automatic bit model_host_ok(int s);
    if (!(en[s] && host_en[s])) return 1'b1;
    if (chk_valid && chk_session == s) return 1'b0;
    return credit[s] || free_count[s] >= 1;
  endfunction

  task automatic model_reset();
    for (int s = 0; s < SESSIONS; s++) begin
      en[s] = 1'b0;
      host_en[s] = 1'b0;
      burst[s] = 16;
      period[s] = 1000;
      free_count[s] = 0;
      countdown[s] = 0;
      credit[s] = 1'b0;
      phase[s] = 1'b0;
    end
    for (int i = 0; i < SLOTS; i++) begin
      slot_held[i] = 1'b0;
      end_due[i] = 1'b0;
      end_due_sent[i] = 1'b0;
    end
    host_held = 1'b0;
    tick_count = 0;
    edge_index = 0;
    ticked = 1'b0;
  endtask

  // Lowers F first, to no less than 0, then C, until the level is at most the cap.
  task automatic lower_to(int s, int cap);
    int excess = level_of(s) - cap;
    int from_free;
    if (excess <= 0) return;
    from_free = (free_count[s] < excess) ? free_count[s] : excess;
    free_count[s] -= from_free;
    excess -= from_free;
    if (excess > 0 && credit[s]) credit[s] = 1'b0;
  endtask

  task automatic model_edge();
    int visit = -1;
    bit refill = 1'b0;
    bit added = 1'b0;
    bit waiting = 1'b0;
    int visit_countdown;
    bit over_before[SESSIONS];
    bit credit_before[SESSIONS];
    bit loaded[SESSIONS];
    int returns[SESSIONS];
    bit took[SESSIONS];
    int ws = cfg_wr_session;

    for (int s = 0; s < SESSIONS; s++) begin
      over_before[s] = holds_of(s) > burst[s];
      credit_before[s] = credit[s];
      loaded[s] = 1'b0;
      returns[s] = 0;
      took[s] = 1'b0;
    end

    // refill decision from the state before the edge
    if (ticked && edge_index - tick_edge - 1 < SESSIONS) visit = int'(edge_index - tick_edge - 1);
    if (visit >= 0 && en[visit]) begin
      refill = countdown[visit] <= 1;
      added = refill && level_of(visit) < burst[visit];
      waiting = host_en[visit] && host_queued(visit) && !credit[visit];
      visit_countdown = refill ? period[visit] : countdown[visit] - 1;
    end

    // ARM take
    if (chk_valid && model_throttled(chk_session)) n_throttled++;
    if (chk_valid && chk_take && en[chk_session]) begin
      free_count[chk_session]--;
      slot_held[chk_tag] = 1'b1;
      slot_owner[chk_tag] = chk_session;
      took[chk_session] = 1'b1;
      n_takes++;
    end

    // orders that ended on the last edge, each held token spent or returned
    for (int i = 0; i < SLOTS; i++) begin
      if (end_due[i] && slot_held[i]) begin
        if (end_due_sent[i]) begin
          n_spends++;
        end else begin
          free_count[slot_owner[i]]++;
          returns[slot_owner[i]]++;
          n_returns++;
        end
        slot_held[i] = 1'b0;
      end
      end_due[i] = slot_end[i];
      end_due_sent[i] = slot_end_sent[i];
    end

    // host frame ends, then a new one is prepared
    if (host_held && (host_return || host_spend)) begin
      if (host_return) begin
        free_count[host_owner]++;
        returns[host_owner]++;
        n_host_return++;
      end
      host_held = 1'b0;
    end
    if (host_take && en[host_take_session] && host_en[host_take_session]) begin
      if (credit_before[host_take_session]) begin
        credit[host_take_session] = 1'b0;
        n_host_credit++;
      end else begin
        free_count[host_take_session]--;
        n_host_free++;
      end
      host_held = 1'b1;
      host_owner = host_take_session;
    end

    // refill
    if (visit >= 0 && en[visit]) begin
      if (refill) n_refills++;
      if (refill && !added) n_refills_lost++;
      if (added) begin
        if (waiting && phase[visit]) begin
          credit[visit] = 1'b1;
          n_refill_credit++;
        end else begin
          free_count[visit]++;
        end
      end
      if (refill && waiting) phase[visit] = !phase[visit];
      countdown[visit] = visit_countdown;
      if (added && took[visit] && returns[visit] > 0) n_meet++;
    end

    // A session over the burst keeps F and C at 0 until enough holds end.
    for (int s = 0; s < SESSIONS; s++) begin
      int cap = (burst[s] > holds_of(s)) ? burst[s] : holds_of(s);
      if (level_of(s) > cap) begin
        check(over_before[s], $sformatf("session %0d rose above its burst without a write", s));
        n_over_drops++;
        lower_to(s, cap);
      end
      if (returns[s] >= 2) n_multi_return++;
      if (returns[s] >= 4) n_four_returns++;
    end

    // loads
    if (open_valid) loaded[open_session] = 1'b1;
    if (cfg_wr_valid && cfg_wr_sel == SEL_EN && cfg_wr_data[0] && !en[ws]) loaded[ws] = 1'b1;
    for (int s = 0; s < SESSIONS; s++) begin
      if (loaded[s]) begin
        free_count[s] = (burst[s] > holds_of(s)) ? burst[s] - holds_of(s) : 0;
        credit[s] = 1'b0;
        phase[s] = 1'b0;
        n_loads++;
      end
    end

    // configuration write, after every other change of the edge
    if (cfg_wr_valid) begin
      case (cfg_wr_sel)
        SEL_EN: en[ws] = cfg_wr_data[0];
        SEL_HOST: host_en[ws] = cfg_wr_data[0];
        SEL_PERIOD: begin
          period[ws] = cfg_wr_data;
          countdown[ws] = cfg_wr_data;
          if (ws == visit) n_period_on_visit++;
        end
        default: begin
          burst[ws] = cfg_wr_data[9:0];
          if (level_of(ws) > burst[ws]) n_clamps++;
          lower_to(ws, burst[ws]);
        end
      endcase
    end
    for (int s = 0; s < SESSIONS; s++) if (loaded[s]) countdown[s] = period[s];

    // throttle tick
    if (tick_count + 1 >= cfg_tick_cycles) begin
      tick_count = 0;
      ticked = 1'b1;
      tick_edge = edge_index;
    end else begin
      tick_count++;
    end
    edge_index++;
  endtask

  // ORDER CONTROL AND SCHEDULER STAND-INS
  // A tag is open from its take to its end. Like order control, the stand-in keeps the tag and
  // its session one edge longer, so the next ARM on it is checked two edges after the end.
  bit tag_open[SLOTS];
  bit tag_busy[SLOTS];
  bit tag_ending[SLOTS];
  int tag_session[SLOTS];
  bit host_prepared;

  task automatic stand_in_reset();
    for (int i = 0; i < SLOTS; i++) begin
      tag_open[i] = 1'b0;
      tag_busy[i] = 1'b0;
      tag_ending[i] = 1'b0;
    end
    host_prepared = 1'b0;
  endtask

  task automatic stand_in_edge();
    for (int i = 0; i < SLOTS; i++) begin
      if (tag_ending[i]) tag_busy[i] = 1'b0;
      tag_ending[i] = slot_end[i];
      if (slot_end[i]) tag_open[i] = 1'b0;
    end
    if (chk_valid && chk_take) begin
      tag_open[chk_tag] = 1'b1;
      tag_busy[chk_tag] = 1'b1;
      tag_session[chk_tag] = chk_session;
    end
    if (host_return || host_spend) host_prepared = 1'b0;
    if (host_take) host_prepared = 1'b1;
  endtask

  // COMPARISON
  bit rd_due = 1'b0;
  bit exp_rd_en, exp_rd_host;
  int exp_rd_burst, exp_rd_period, exp_rd_tokens;

  always @(posedge clk) begin
    if (rst) begin
      model_reset();
      stand_in_reset();
      rd_due = 1'b1;
      exp_rd_en = 1'b0;
      exp_rd_host = 1'b0;
      exp_rd_burst = 0;
      exp_rd_period = 0;
      exp_rd_tokens = 0;
    end else begin
      if (rd_due) begin
        check(rd_en == exp_rd_en && rd_host == exp_rd_host && rd_burst == exp_rd_burst &&
                  rd_period == exp_rd_period && rd_tokens == exp_rd_tokens,
              $sformatf("read-back en %b host %b burst %0d period %0d tokens %0d, expected %b %b %0d %0d %0d",
                        rd_en, rd_host, rd_burst, rd_period, rd_tokens, exp_rd_en, exp_rd_host,
                        exp_rd_burst, exp_rd_period, exp_rd_tokens));
      end
      check(chk_throttled == model_throttled(chk_session), $sformatf(
            "chk_throttled %b for session %0d, expected %b (F %0d)", chk_throttled, chk_session,
            model_throttled(chk_session), free_count[chk_session]));
      for (int s = 0; s < SESSIONS; s++) begin
        if (host_ok[s] !== model_host_ok(s)) begin
          check(1'b0, $sformatf("host_ok[%0d] %b, expected %b (F %0d, C %0d)", s, host_ok[s],
                                model_host_ok(s), free_count[s], credit[s]));
        end
      end
      checks++;
      if (chk_valid && host_queued(chk_session) && en[chk_session] && host_en[chk_session])
        n_host_wait_chk++;

      exp_rd_en = en[rd_session];
      exp_rd_host = host_en[rd_session];
      exp_rd_burst = burst[rd_session];
      exp_rd_period = period[rd_session];
      exp_rd_tokens = free_count[rd_session];
      rd_due = 1'b1;

      model_edge();
      stand_in_edge();
    end
  end

  // STIMULUS
  // Inputs change at the falling edge. The stand-ins keep the rules that order control and the
  // scheduler keep: a check on a free tag, a take only when not throttled, ends only of open
  // orders, one prepared host frame and a host take only where host_ok allows it.
  int arm_percent = 60;
  int take_percent = 85;
  int end_percent = 12;
  int sent_percent = 50;
  int group_end_permille = 10;
  int host_take_percent = 40;
  int host_end_percent = 35;
  int write_permille = 40;
  int open_permille = 6;
  int burst_max = 6;
  int period_max = 3;
  int hot_percent = 85;
  int hot_count = 4;
  int pending_permille = 30;
  bit meet_mode = 1'b0;

  int hot_list[4] = '{SESSIONS - 1, 0, 1, 2};

  function automatic int pick_session();
    if ($urandom_range(0, 99) < hot_percent) return hot_list[$urandom_range(0, hot_count - 1)];
    return $urandom_range(0, SESSIONS - 1);
  endfunction

  task automatic idle_inputs();
    cfg_wr_valid = 1'b0;
    open_valid = 1'b0;
    chk_valid = 1'b0;
    chk_take = 1'b0;
    slot_end = 4'd0;
    slot_end_sent = 4'd0;
    host_take = 1'b0;
    host_return = 1'b0;
    host_spend = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (tag_busy[i]) slot_session[i*SW+:SW] = SW'(tag_session[i]);
      else slot_session[i*SW+:SW] = SW'($urandom_range(0, SESSIONS - 1));
    end
  endtask

  task automatic random_inputs();
    int free_tags[$];
    idle_inputs();

    // configuration write
    if ($urandom_range(0, 999) < write_permille) begin
      cfg_wr_valid = 1'b1;
      cfg_wr_session = SW'(pick_session());
      cfg_wr_sel = 2'($urandom_range(0, 3));
      case (cfg_wr_sel)
        SEL_BURST:
        cfg_wr_data = ($urandom_range(0, 9) == 0) ? 16'($urandom_range(1, 1023)) :
            16'($urandom_range(1, burst_max));
        SEL_PERIOD:
        cfg_wr_data = ($urandom_range(0, 19) == 0) ? 16'($urandom_range(1, 65535)) :
            16'($urandom_range(1, period_max));
        SEL_EN: cfg_wr_data = 16'($urandom_range(0, 3) != 0);
        default: cfg_wr_data = 16'($urandom_range(0, 1));
      endcase
    end
    if ($urandom_range(0, 999) < open_permille) begin
      open_valid = 1'b1;
      open_session = SW'(pick_session());
    end

    // ARM check on a free tag
    for (int i = 0; i < SLOTS; i++) if (!tag_busy[i]) free_tags.push_back(i);
    if (free_tags.size() > 0 && $urandom_range(0, 99) < arm_percent) begin
      chk_valid = 1'b1;
      chk_tag = 2'(free_tags[$urandom_range(0, free_tags.size() - 1)]);
      chk_session = SW'(pick_session());
      slot_session[chk_tag*SW+:SW] = chk_session;
      chk_take = !model_throttled(chk_session) && $urandom_range(0, 99) < take_percent;
    end else begin
      chk_session = SW'(pick_session());
    end

    // order ends, alone or a whole session at once as a session reset does
    if ($urandom_range(0, 999) < group_end_permille) begin
      int victim = pick_session();
      for (int i = 0; i < SLOTS; i++) begin
        if (tag_open[i] && tag_session[i] == victim) begin
          slot_end[i] = 1'b1;
          slot_end_sent[i] = 1'b0;
        end
      end
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (tag_open[i] && $urandom_range(0, 99) < end_percent) begin
          slot_end[i] = 1'b1;
          slot_end_sent[i] = $urandom_range(0, 99) < sent_percent;
        end
      end
    end

    // On the scan's visit of a hot session its ARM and a write meet the refill, and the tokens
    // of orders that ended on the edge before come back on the same edge.
    if (meet_mode) begin
      for (int k = 0; k < hot_count; k++) begin
        int hot = hot_list[k];
        if (edges_to_visit(hot) == 1) begin
          for (int i = 0; i < SLOTS; i++) begin
            if (tag_open[i] && tag_session[i] == hot && $urandom_range(0, 1)) begin
              slot_end[i] = 1'b1;
              slot_end_sent[i] = $urandom_range(0, 2) == 0;
            end
          end
        end
        if (edges_to_visit(hot) == 0) begin
          if (free_tags.size() > 0) begin
            chk_valid = 1'b1;
            chk_tag = 2'(free_tags[$urandom_range(0, free_tags.size() - 1)]);
            chk_session = SW'(hot);
            slot_session[chk_tag*SW+:SW] = chk_session;
            chk_take = !model_throttled(hot);
          end
          if ($urandom_range(0, 3) == 0) begin
            cfg_wr_valid = 1'b1;
            cfg_wr_session = SW'(hot);
            cfg_wr_sel = ($urandom_range(0, 1)) ? SEL_BURST : SEL_PERIOD;
            cfg_wr_data = (cfg_wr_sel == SEL_BURST) ? 16'($urandom_range(1, 8)) :
                16'($urandom_range(1, 2));
          end
        end
      end
    end

    // host segments
    for (int s = 0; s < SESSIONS; s++) begin
      if ($urandom_range(0, 999) < pending_permille) host_pending[s] = !host_pending[s];
      if ($urandom_range(0, 999) < pending_permille) host_served[s] = !host_served[s];
      if ($urandom_range(0, 999) < pending_permille) host_behind[s] = !host_behind[s];
    end
    if (host_prepared && $urandom_range(0, 99) < host_end_percent) begin
      if ($urandom_range(0, 1)) host_return = 1'b1;
      else host_spend = 1'b1;
    end
    if ((!host_prepared || host_return || host_spend) && $urandom_range(0, 99) < host_take_percent) begin
      int s = pick_session();
      if (host_pending[s] && model_host_ok(s)) begin
        host_take = 1'b1;
        host_take_session = SW'(s);
      end
    end

    rd_session = ($urandom_range(0, 3) == 0) ? SW'($urandom_range(0, SESSIONS - 1)) :
        SW'(pick_session());
  endtask

  task automatic run_random(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      random_inputs();
    end
  endtask

  // DIRECTED STEPS
  // Each step sets the inputs of one edge at the falling edge before it.
  task automatic step();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic settle();
    @(negedge clk);
    idle_inputs();
    @(posedge clk);
  endtask

  task automatic write(int s, bit [1:0] sel, int data);
    step();
    cfg_wr_valid = 1'b1;
    cfg_wr_session = SW'(s);
    cfg_wr_sel = sel;
    cfg_wr_data = 16'(data);
  endtask

  task automatic arm(int s, int tag, bit take);
    chk_valid = 1'b1;
    chk_tag = 2'(tag);
    chk_session = SW'(s);
    slot_session[tag*SW+:SW] = SW'(s);
    chk_take = take;
  endtask

  task automatic read_tokens(int s, int expected, string what);
    step();
    rd_session = SW'(s);
    @(posedge clk);
    #0.1;
    check(rd_tokens == expected, $sformatf("%s: THR_TOKENS %0d, expected %0d", what, rd_tokens,
                                           expected));
  endtask

  // The edge on which the scan next visits session s, counted from the next edge.
  function automatic int edges_to_visit(int s);
    longint next_tick = edge_index + (cfg_tick_cycles - 1 - tick_count);
    longint visit_edge = (ticked ? tick_edge : next_tick) + 1 + s;
    if (visit_edge < edge_index) visit_edge = next_tick + 1 + s;
    return int'(visit_edge - edge_index);
  endfunction

  task automatic directed();
    int s = 5;
    int waits;

    // open orders and the prepared host frame end first
    step();
    for (int i = 0; i < SLOTS; i++) begin
      slot_end[i] = tag_open[i];
      slot_end_sent[i] = 1'b1;
    end
    host_spend = host_prepared;
    settle();
    write(s, SEL_HOST, 0);
    write(s, SEL_EN, 0);

    // last token taken, next ARM of the session refused on the following edge
    write(s, SEL_PERIOD, 65535);
    write(s, SEL_BURST, 2);
    write(s, SEL_EN, 1);
    step();
    arm(s, 0, 1'b1);
    step();
    arm(s, 1, 1'b1);
    #0.1;
    check(!chk_throttled, "second of two tokens refused");
    step();
    arm(s, 2, 1'b0);
    #0.1;
    check(chk_throttled, "ARM on the edge after the last take not refused");
    settle();
    read_tokens(s, 0, "after two takes");

    // four orders cut by a session reset return four tokens
    step();
    slot_end = 4'b0011;
    slot_end_sent = 4'b0000;
    settle();
    read_tokens(s, 2, "after two returns on one edge");
    write(s, SEL_BURST, 4);
    write(s, SEL_EN, 0);
    write(s, SEL_EN, 1);
    for (int t = 0; t < 4; t++) begin
      step();
      arm(s, t, 1'b1);
    end
    settle();
    read_tokens(s, 0, "four orders open");
    step();
    slot_end = 4'b1111;
    slot_end_sent = 4'b0000;
    settle();
    read_tokens(s, 4, "four returns on one edge");

    // a lowered burst below the holds keeps F at 0 until enough holds end
    for (int t = 0; t < 4; t++) begin
      step();
      arm(s, t, 1'b1);
    end
    write(s, SEL_BURST, 2);
    settle();
    read_tokens(s, 0, "burst lowered below four holds");
    step();
    slot_end = 4'b0001;
    settle();
    read_tokens(s, 0, "return with three holds over a burst of 2");
    step();
    slot_end = 4'b0010;
    slot_end_sent = 4'b0010;
    settle();
    read_tokens(s, 0, "spend with two holds over a burst of 2");
    step();
    slot_end = 4'b1100;
    settle();
    read_tokens(s, 2, "both remaining holds returned");

    // a lowering write on the edge of a take leaves F at 0, not below
    write(s, SEL_EN, 0);
    write(s, SEL_BURST, 3);
    write(s, SEL_EN, 1);
    step();
    arm(s, 0, 1'b1);
    write(s, SEL_BURST, 1);
    arm(s, 1, 1'b1);
    #0.1;
    check(!chk_throttled, "take beside the lowering write refused");
    settle();
    read_tokens(s, 0, "burst lowered to 1 on the edge of the second take");
    step();
    arm(s, 2, 1'b0);
    #0.1;
    check(chk_throttled, "ARM not refused with two holds over a burst of 1");
    step();
    slot_end = 4'b0001;
    settle();
    read_tokens(s, 0, "return with two holds over a burst of 1");
    step();
    slot_end = 4'b0010;
    settle();
    read_tokens(s, 1, "last hold returned under a burst of 1");

    // holds taken while disabled are not marked and return nothing
    write(s, SEL_BURST, 2);
    write(s, SEL_EN, 0);
    step();
    arm(s, 0, 1'b1);
    step();
    arm(s, 1, 1'b1);
    write(s, SEL_EN, 1);
    settle();
    read_tokens(s, 2, "enable with two unmarked orders open");
    step();
    slot_end = 4'b0011;
    settle();
    read_tokens(s, 2, "ends of unmarked orders");

    // a host segment and an ARM meet on the last token
    write(s, SEL_BURST, 1);
    write(s, SEL_HOST, 1);
    write(s, SEL_EN, 0);
    write(s, SEL_EN, 1);
    step();
    host_pending[s] = 1'b1;
    #0.1;
    check(host_ok[s], "host segment refused with a free token");
    step();
    arm(s, 0, 1'b1);
    #0.1;
    check(!host_ok[s], "host segment allowed beside an ARM check of its session");
    step();
    #0.1;
    check(!host_ok[s], "host segment allowed after the ARM took the last token");
    settle();
    step();
    slot_end = 4'b0001;
    settle();
    step();
    #0.1;
    check(host_ok[s], "host segment refused after the token returned");
    host_take = 1'b1;
    host_take_session = SW'(s);
    step();
    arm(s, 1, 1'b0);
    #0.1;
    check(chk_throttled, "ARM not refused while the host frame holds the token");
    step();
    host_return = 1'b1;
    settle();
    read_tokens(s, 1, "host frame cancelled");

    // a returned token is seen by the check two edges after the end, and the tag can take again
    step();
    arm(s, 0, 1'b1);
    step();
    slot_end = 4'b0001;
    step();
    arm(s, 1, 1'b0);
    #0.1;
    check(chk_throttled, "ARM checked on the edge of the return not refused");
    step();
    arm(s, 0, 1'b1);
    #0.1;
    check(!chk_throttled, "ARM on the tag of the returned order refused two edges after the end");
    settle();
    read_tokens(s, 0, "returned token taken again");

    // the hold of a sent order fills the burst on the refill visit of the edge after the end
    write(s, SEL_HOST, 0);
    write(s, SEL_PERIOD, 1);
    while (edges_to_visit(s) != 1) step();
    slot_end = 4'b0001;
    slot_end_sent = 4'b0001;
    step();
    step();
    arm(s, 1, 1'b0);
    #0.1;
    check(chk_throttled, "refill of the spend edge added a token over the hold");
    settle();
    read_tokens(s, 0, "refill lost on the spend edge");

    // the first refilled token is seen by the check on the edge after its visit
    step();
    waits = edges_to_visit(s);
    repeat (waits) step();
    arm(s, 1, 1'b0);
    #0.1;
    check(chk_throttled, "ARM checked on the refill edge not refused");
    step();
    arm(s, 1, 1'b1);
    #0.1;
    check(!chk_throttled, "ARM checked on the edge after the refill refused");
    step();
    slot_end = 4'b0010;
    slot_end_sent = 4'b0010;
    settle();
    write(s, SEL_EN, 0);
    host_pending[s] = 1'b0;
    settle();
  endtask

  // SEGMENTS BEHIND A SERVED HEAD
  // Steps to the edge after the next refill visit of session s.
  task automatic pass_visit(int s);
    int waits = edges_to_visit(s);
    repeat (waits) step();
    step();
  endtask

  // A head that the scheduler serves does not wait, while a segment behind it, or behind a
  // head that the buffer still loads, waits. Every refill here adds a token, so while one
  // waits they alternate between F and C, starting with F after the enable.
  task automatic behind_directed();
    int s = 6;

    step();
    for (int i = 0; i < SLOTS; i++) begin
      slot_end[i] = tag_open[i];
      slot_end_sent[i] = 1'b1;
    end
    host_spend = host_prepared;
    host_pending[s] = 1'b0;
    host_served[s] = 1'b0;
    host_behind[s] = 1'b0;
    settle();
    write(s, SEL_HOST, 1);
    write(s, SEL_PERIOD, 65535);
    write(s, SEL_BURST, 16);
    write(s, SEL_EN, 0);
    write(s, SEL_EN, 1);

    // twelve tokens spent by orders, so refills have room
    for (int round = 0; round < 3; round++) begin
      for (int tag = 0; tag < SLOTS; tag++) begin
        step();
        arm(s, tag, 1'b1);
      end
      step();
      slot_end = 4'b1111;
      slot_end_sent = 4'b1111;
      settle();
    end
    read_tokens(s, 4, "twelve tokens spent");
    write(s, SEL_PERIOD, 1);

    // the served head alone
    host_pending[s] = 1'b1;
    host_served[s] = 1'b1;
    pass_visit(s);
    read_tokens(s, 5, "refill with only the served head");
    pass_visit(s);
    read_tokens(s, 6, "second refill with only the served head");

    // a segment behind the served head
    host_behind[s] = 1'b1;
    pass_visit(s);
    read_tokens(s, 7, "first refill with a segment behind the served head");
    pass_visit(s);
    read_tokens(s, 7, "second refill with a segment behind the served head, to C");
    pass_visit(s);
    read_tokens(s, 8, "refill with the credit held");
    step();
    host_take = 1'b1;
    host_take_session = SW'(s);
    step();
    host_spend = 1'b1;
    settle();
    read_tokens(s, 8, "host frame sent on the credit");

    // the new head loading, its pending flag low
    host_pending[s] = 1'b0;
    host_served[s] = 1'b0;
    pass_visit(s);
    read_tokens(s, 9, "first refill while the new head loads");
    pass_visit(s);
    read_tokens(s, 9, "second refill while the new head loads, to C");
    step();
    host_take = 1'b1;
    host_take_session = SW'(s);
    step();
    host_spend = 1'b1;
    settle();

    // nothing queued
    host_behind[s] = 1'b0;
    pass_visit(s);
    pass_visit(s);
    read_tokens(s, 11, "refills with no segment queued");
    write(s, SEL_EN, 0);
    settle();
  endtask

  // RUN
  task automatic reset_for(int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  initial begin
    idle_inputs();
    repeat (3) @(negedge clk);
    rst = 1'b0;

    directed();
    behind_directed();

    // fast ticks and short periods, so refills are frequent
    cfg_tick_cycles = 16'd64;
    run_random(RANDOM_CYCLES);

    // many writes, large bursts now and then
    write_permille = 200;
    burst_max = 3;
    run_random(RANDOM_CYCLES / 4);
    write_permille = 40;
    burst_max = 6;

    // the reset tick and longer periods
    cfg_tick_cycles = 16'd391;
    period_max = 2;
    run_random(RANDOM_CYCLES / 2);

    // tick register changed in traffic
    for (int k = 0; k < 8; k++) begin
      cfg_tick_cycles = 16'($urandom_range(64, 200));
      run_random(RANDOM_CYCLES / 16);
    end
    cfg_tick_cycles = 16'd64;
    period_max = 3;

    // reset in traffic, then a check in the first cycle after it
    reset_for(2);
    random_inputs();
    run_random(RANDOM_CYCLES / 2);
    reset_for(1);
    idle_inputs();
    arm(0, 0, 1'b0);
    run_random(RANDOM_CYCLES / 4);

    // one or two sessions, many small bursts, so every change meets the others on one edge
    hot_percent = 97;
    hot_count = 2;
    write_permille = 150;
    burst_max = 3;
    period_max = 1;
    run_random(RANDOM_CYCLES);
    meet_mode = 1'b1;
    write_permille = 20;
    burst_max = 8;
    arm_percent = 5;
    end_percent = 3;
    run_random(RANDOM_CYCLES);
    meet_mode = 1'b0;
    arm_percent = 60;
    end_percent = 12;
    hot_percent = 85;
    hot_count = 4;
    write_permille = 40;
    burst_max = 6;
    period_max = 3;

    // few ARMs, so the host segments meet refills and the credit
    arm_percent = 10;
    pending_permille = 80;
    run_random(RANDOM_CYCLES / 2);
    arm_percent = 60;

    directed();
    behind_directed();
    run_random(RANDOM_CYCLES / 8);

    $display("events: throttled %0d takes %0d returns %0d spends %0d multi-return edges %0d",
             n_throttled, n_takes, n_returns, n_spends, n_multi_return);
    $display("        four-return edges %0d refills %0d lost %0d to credit %0d", n_four_returns,
             n_refills, n_refills_lost, n_refill_credit);
    $display("        host takes from credit %0d from F %0d host returns %0d loads %0d",
             n_host_credit, n_host_free, n_host_return, n_loads);
    $display("        burst clamps %0d drops over the burst %0d period writes on a visit %0d",
             n_clamps, n_over_drops, n_period_on_visit);
    $display("        take, return and refill on one edge %0d, host waits on a check %0d", n_meet,
             n_host_wait_chk);
    check(n_throttled > 1000 && n_takes > 1000 && n_returns > 1000 && n_spends > 1000,
          "too few checks, takes, returns or spends");
    check(n_multi_return > 20 && n_four_returns > 0, "too few edges with several returns");
    check(n_refills > 1000 && n_refills_lost > 100 && n_refill_credit > 20,
          "too few refills, lost refills or refills to the credit");
    check(n_host_credit > 20 && n_host_free > 100 && n_host_return > 100,
          "too few host takes or returns");
    check(n_loads > 100 && n_clamps > 20 && n_over_drops > 10, "too few loads, clamps or drops");
    check(n_period_on_visit > 0 && n_meet > 10 && n_host_wait_chk > 100,
          "too few meetings on one edge");
    if (errors != 0) $fatal(1, "FAIL: %0d of %0d checks failed", errors, checks);
    $display("PASS tb_mst_order_throttle: %0d checks", checks);
    $finish;
  end

endmodule
