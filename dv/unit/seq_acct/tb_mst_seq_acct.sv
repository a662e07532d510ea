`timescale 1ns / 1ps

module tb_mst_seq_acct;

  localparam int SESSIONS = 64;
  localparam int SEQ_WIDTH = 32;
  localparam int CYCLES = 40000;
  localparam int WATCHDOG = 200000;

  localparam logic [2:0] TXE_ORDER = 3'd0;
  localparam logic [2:0] TXE_HOST = 3'd1;
  localparam logic [2:0] TXE_RETX = 3'd2;
  localparam logic [2:0] TXE_CTRL = 3'd3;

  logic        clk = 1'b0;
  logic        rst = 1'b1;

  logic        eng_una_valid;
  logic [ 5:0] eng_una_session;
  logic [31:0] eng_una;
  logic [31:0] eng_wnd;
  logic        eng_snd_init_valid;
  logic [31:0] eng_snd_init;
  logic        eng_snd_bump_valid;
  logic [ 5:0] eng_snd_bump_session;
  logic        eng_reset_stb;
  logic [ 5:0] eng_reset_session;
  logic        bld_txe_valid;
  logic [ 5:0] bld_txe_session;
  logic [ 2:0] bld_txe_kind;
  logic [10:0] bld_txe_len;
  logic        bld_txe_good;
  logic [ 5:0] ord_uw_session;
  logic [16:0] sqa_uw_bytes;
  logic [ 5:0] sch_uw_session;
  logic [16:0] sqa_uw_bytes_sch;
  logic [ 5:0] bld_sqa_session;
  logic [31:0] sqa_snd_nxt;
  logic        sqa_uw_idle;
  logic        sqa_uw_idle_sch;
  logic [ 5:0] eng_sqa_session;
  logic [31:0] sqa_eng_snd_nxt;

  mst_seq_acct #(
      .SESSIONS (SESSIONS),
      .SEQ_WIDTH(SEQ_WIDTH)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .eng_una_valid       (eng_una_valid),
      .eng_una_session     (eng_una_session),
      .eng_una             (eng_una),
      .eng_wnd             (eng_wnd),
      .eng_snd_init_valid  (eng_snd_init_valid),
      .eng_snd_init        (eng_snd_init),
      .eng_snd_bump_valid  (eng_snd_bump_valid),
      .eng_snd_bump_session(eng_snd_bump_session),
      .eng_reset_stb       (eng_reset_stb),
      .eng_reset_session   (eng_reset_session),
      .bld_txe_valid       (bld_txe_valid),
      .bld_txe_session     (bld_txe_session),
      .bld_txe_kind        (bld_txe_kind),
      .bld_txe_len         (bld_txe_len),
      .bld_txe_good        (bld_txe_good),
      .ord_uw_session      (ord_uw_session),
      .sqa_uw_bytes        (sqa_uw_bytes),
      .sqa_uw_idle         (sqa_uw_idle),
      .sch_uw_session      (sch_uw_session),
      .sqa_uw_bytes_sch    (sqa_uw_bytes_sch),
      .sqa_uw_idle_sch     (sqa_uw_idle_sch),
      .bld_sqa_session     (bld_sqa_session),
      .sqa_snd_nxt         (sqa_snd_nxt),
      .eng_sqa_session     (eng_sqa_session),
      .sqa_eng_snd_nxt     (sqa_eng_snd_nxt)
  );

  always #1.28 clk = ~clk;

  // REFERENCE MODEL
  // Each session keeps the send sequence as RFC 9293 names it, in 64-bit integers
  // that never wrap, plus the 32-bit offset of its initial send sequence number.
  longint unsigned ref_una[SESSIONS];
  longint unsigned ref_nxt[SESSIONS];
  longint unsigned ref_wnd[SESSIONS];
  logic [31:0] ref_base[SESSIONS];
  int bumps[SESSIONS];
  int checks = 0;
  int cycle = 0;
  int stat_new = 0;
  int stat_abort = 0;
  int stat_wrap = 0;
  int stat_ack = 0;
  int stat_reset = 0;

  function automatic logic [31:0] seq_of(int s, longint unsigned value);
    return ref_base[s] + 32'(value);
  endfunction

  function automatic logic [16:0] usable_of(int s);
    longint unsigned flight = ref_nxt[s] - ref_una[s];
    if (flight >= ref_wnd[s]) return 17'd0;
    if (ref_wnd[s] - flight > 64'h1ffff) return 17'h1ffff;
    return 17'(ref_wnd[s] - flight);
  endfunction

  task automatic ref_reset();
    for (int s = 0; s < SESSIONS; s++) begin
      ref_una[s] = 0;
      ref_nxt[s] = 0;
      ref_wnd[s] = 0;
      ref_base[s] = 32'd0;
      bumps[s] = 2;
    end
  endtask

  // Checks the read ports, then applies the inputs that the design samples on this edge.
  // Stimulus changes on the falling edge, so both see settled values.
  always @(posedge clk) begin
    if (rst) begin
      ref_reset();
    end else begin
      if (sqa_snd_nxt !== seq_of(bld_sqa_session, ref_nxt[bld_sqa_session]))
        $error(
            "cycle %0d session %0d SND.NXT %h expected %h",
            cycle,
            bld_sqa_session,
            sqa_snd_nxt,
            seq_of(
                bld_sqa_session, ref_nxt[bld_sqa_session]
            )
        );
      if (sqa_uw_bytes !== usable_of(ord_uw_session))
        $error(
            "cycle %0d session %0d usable window %0d expected %0d",
            cycle,
            ord_uw_session,
            sqa_uw_bytes,
            usable_of(
                ord_uw_session
            )
        );
      if (sqa_uw_bytes_sch !== usable_of(sch_uw_session))
        $error(
            "cycle %0d session %0d scheduler usable window %0d expected %0d",
            cycle,
            sch_uw_session,
            sqa_uw_bytes_sch,
            usable_of(
                sch_uw_session
            )
        );
      if (sqa_eng_snd_nxt !== seq_of(eng_sqa_session, ref_nxt[eng_sqa_session]))
        $error("cycle %0d session %0d engine SND.NXT %h", cycle, eng_sqa_session, sqa_eng_snd_nxt);
      if (sqa_uw_idle !== (ref_nxt[ord_uw_session] == ref_una[ord_uw_session]))
        $error("cycle %0d session %0d idle flag %b", cycle, ord_uw_session, sqa_uw_idle);
      if (sqa_uw_idle_sch !== (ref_nxt[sch_uw_session] == ref_una[sch_uw_session]))
        $error("cycle %0d session %0d idle flag %b", cycle, sch_uw_session, sqa_uw_idle_sch);
      checks += 6;

      for (int s = 0; s < SESSIONS; s++) begin
        if (eng_snd_init_valid && eng_una_session == s) begin
          // the update of an open names SND.UNA one below SND.NXT, as after a SYN
          ref_base[s] = eng_snd_init - 32'd1;
          ref_una[s]  = 0;
          ref_nxt[s]  = 1;
          ref_wnd[s]  = eng_wnd;
        end else begin
          // an update is judged against SND.NXT before this edge
          if (eng_una_valid && eng_una_session == s) begin
            logic [31:0] step32;
            longint unsigned step;
            step32 = eng_una - seq_of(s, ref_una[s]);
            step   = step32;
            if (step <= ref_nxt[s] - ref_una[s]) begin
              ref_una[s] += step;
              ref_wnd[s] = eng_wnd;
            end
          end
          if (bld_txe_valid && bld_txe_good && bld_txe_session == s
              && (bld_txe_kind == TXE_ORDER || bld_txe_kind == TXE_HOST))
            ref_nxt[s] += bld_txe_len;
          if (eng_snd_bump_valid && eng_snd_bump_session == s) ref_nxt[s] += 1;
          // a session reset leaves nothing in flight and no window
          if (eng_reset_stb && eng_reset_session == s) begin
            ref_una[s] = ref_nxt[s];
            ref_wnd[s] = 0;
          end
        end
      end
    end
  end

  initial begin
    while (cycle < WATCHDOG) begin
      @(posedge clk);
      cycle++;
    end
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  // STIMULUS
  task automatic idle_inputs();
    eng_una_valid <= 1'b0;
    eng_una_session <= '0;
    eng_una <= '0;
    eng_wnd <= '0;
    eng_snd_init_valid <= 1'b0;
    eng_snd_init <= '0;
    eng_snd_bump_valid <= 1'b0;
    eng_snd_bump_session <= '0;
    eng_reset_stb <= 1'b0;
    eng_reset_session <= '0;
    bld_txe_valid <= 1'b0;
    bld_txe_session <= '0;
    bld_txe_kind <= TXE_CTRL;
    bld_txe_len <= '0;
    bld_txe_good <= 1'b0;
  endtask

  task automatic open_session(int s, logic [31:0] iss);
    eng_snd_init_valid <= 1'b1;
    eng_snd_init <= iss + 32'd1;
    eng_una_valid <= 1'b1;
    eng_una_session <= 6'(s);
    eng_una <= iss;
    eng_wnd <= 32'($urandom_range(0, 3) * 1000);
    bumps[s] = 1;
  endtask

  task automatic transmit(int s, logic [2:0] kind, int len, logic good);
    bld_txe_valid <= 1'b1;
    bld_txe_session <= 6'(s);
    bld_txe_kind <= kind;
    bld_txe_len <= 11'(len);
    bld_txe_good <= good;
  endtask

  task automatic acknowledge(int s, logic [31:0] una, logic [31:0] wnd);
    eng_una_valid <= 1'b1;
    eng_una_session <= 6'(s);
    eng_una <= una;
    eng_wnd <= wnd;
  endtask

  // One cycle of random traffic; the sender keeps new data inside the reference window.
  task automatic random_cycle(int focus);
    int   s;
    logic acked = 1'b0;
    idle_inputs();
    ord_uw_session  <= 6'($urandom_range(0, SESSIONS - 1));
    sch_uw_session  <= 6'($urandom_range(0, SESSIONS - 1));
    bld_sqa_session <= 6'($urandom_range(0, SESSIONS - 1));
    eng_sqa_session <= 6'($urandom_range(0, SESSIONS - 1));
    if (focus >= 0 && $urandom_range(0, 1)) begin
      ord_uw_session  <= 6'(focus);
      bld_sqa_session <= 6'(focus);
    end

    s = (focus >= 0 && $urandom_range(0, 2) != 0) ? focus : $urandom_range(0, SESSIONS - 1);
    if ($urandom_range(0, 99) < 45) begin
      int   room = usable_of(s);
      int   kind = $urandom_range(0, 3);
      int   len = $urandom_range(1, 1460);
      logic good = $urandom_range(0, 5) != 0;
      if ((kind == TXE_ORDER || kind == TXE_HOST) && good) begin
        if (room == 0) good = 1'b0;
        else len = $urandom_range(1, room > 1460 ? 1460 : room);
      end
      if (!good) stat_abort++;
      else if (kind <= 1) stat_new++;
      transmit(s, 3'(kind), len, good);
    end

    s = (focus >= 0 && $urandom_range(0, 2) != 0) ? focus : $urandom_range(0, SESSIONS - 1);
    if ($urandom_range(0, 99) < 35) begin
      longint unsigned flight = ref_nxt[s] - ref_una[s];
      longint unsigned step = flight == 0 ? 0 : $urandom_range(0, 32'(flight));
      logic [31:0] wnd = $urandom_range(0, 9) == 0 ? 32'd0 : $urandom_range(0, 200000);
      // now and then an update outside [SND.UNA, SND.NXT], which must be ignored
      if ($urandom_range(0, 19) == 0) step = flight + 1 + $urandom_range(0, 1000);
      acknowledge(s, seq_of(s, ref_una[s] + step), wnd);
      acked = 1'b1;
      stat_ack++;
    end

    s = $urandom_range(0, SESSIONS - 1);
    if ($urandom_range(0, 99) < 2 && bumps[s] < 2) begin
      eng_snd_bump_valid   <= 1'b1;
      eng_snd_bump_session <= 6'(s);
      bumps[s]++;
    end

    s = $urandom_range(0, SESSIONS - 1);
    if ($urandom_range(0, 999) < 2) begin
      eng_reset_stb <= 1'b1;
      eng_reset_session <= 6'(s);
      stat_reset++;
    end

    s = $urandom_range(0, SESSIONS - 1);
    if ($urandom_range(0, 999) < 3 && s != focus && !acked) open_session(s, $urandom());
    @(negedge clk);
  endtask

  // Opens every session, some close to the end of the sequence space.
  task automatic open_all();
    for (int s = 0; s < SESSIONS; s++) begin
      idle_inputs();
      open_session(s, (s % 4 == 0) ? 32'hffff_ffff - 32'($urandom_range(0, 3000)) : $urandom());
      @(negedge clk);
    end
    for (int s = 0; s < SESSIONS; s++) begin
      idle_inputs();
      acknowledge(s, ref_base[s], 32'(20000 + $urandom_range(0, 60000)));
      @(negedge clk);
    end
  endtask

  // Usable window across the wrap, with ACK and transmit events on the same edge.
  task automatic wrap_case();
    logic [31:0] iss = 32'hffff_fc00;
    int s = 5;
    idle_inputs();
    open_session(s, iss);
    @(negedge clk);
    idle_inputs();
    acknowledge(s, iss, 32'd3000);
    @(negedge clk);
    for (int i = 0; i < 6; i++) begin
      idle_inputs();
      ord_uw_session  <= 6'(s);
      bld_sqa_session <= 6'(s);
      transmit(s, TXE_HOST, 400, 1'b1);
      if (i >= 2) acknowledge(s, seq_of(s, ref_una[s] + 300), 32'd3000);
      @(negedge clk);
    end
    idle_inputs();
    transmit(s, TXE_ORDER, 64, 1'b0);
    @(negedge clk);
    idle_inputs();
    acknowledge(s, seq_of(s, ref_nxt[s]), 32'd1000);
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    if (ref_base[s] + 32'(ref_nxt[s]) >= iss) $error("wrap case did not wrap");
    stat_wrap++;
  endtask

  // Reset with data in flight and a transmit event on the same edge, then a reopen.
  task automatic reset_case();
    int s = 12;
    idle_inputs();
    open_session(s, 32'h7fff_ff00);
    @(negedge clk);
    idle_inputs();
    acknowledge(s, ref_base[s], 32'd9000);
    @(negedge clk);
    for (int i = 0; i < 4; i++) begin
      idle_inputs();
      transmit(s, TXE_HOST, 700, 1'b1);
      @(negedge clk);
    end
    idle_inputs();
    ord_uw_session <= 6'(s);
    sch_uw_session <= 6'(s);
    transmit(s, TXE_ORDER, 200, 1'b1);
    eng_reset_stb <= 1'b1;
    eng_reset_session <= 6'(s);
    stat_reset++;
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    if (sqa_uw_bytes !== 17'd0 || sqa_uw_bytes_sch !== 17'd0 || !sqa_uw_idle || !sqa_uw_idle_sch)
      $error("session %0d has a window or data in flight after its reset", s);
    checks++;
    open_session(s, 32'h0000_0100);
    @(negedge clk);
    idle_inputs();
    acknowledge(s, ref_base[s], 32'd4000);
    @(negedge clk);
    idle_inputs();
    transmit(s, TXE_ORDER, 300, 1'b1);
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
  endtask

  initial begin
    ref_reset();
    idle_inputs();
    ord_uw_session  = '0;
    sch_uw_session  = '0;
    bld_sqa_session = '0;
    eng_sqa_session = '0;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // an open in the first cycle after reset
    open_session(9, 32'h1234_5678);
    @(negedge clk);

    open_all();
    wrap_case();
    reset_case();
    for (int i = 0; i < CYCLES; i++) begin
      random_cycle((i / 2000) % SESSIONS);
      if (i == CYCLES / 2) begin
        // reset in mid-traffic, then an open on the first cycle after it
        rst = 1'b1;
        repeat (3) @(negedge clk);
        rst = 1'b0;
        idle_inputs();
        open_session(3, 32'hffff_fff0);
        @(negedge clk);
        open_all();
        wrap_case();
      end
    end
    idle_inputs();
    repeat (4) @(negedge clk);
    if (stat_new < 1000 || stat_abort < 100 || stat_ack < 1000 || stat_reset < 20)
      $error(
          "too little traffic: %0d new, %0d aborted, %0d ACK, %0d resets",
          stat_new,
          stat_abort,
          stat_ack,
          stat_reset
      );
    $display(
        "PASS tb_mst_seq_acct: %0d checks, %0d new-data events, %0d aborted, %0d ACK updates, %0d wrap cases, %0d session resets",
        checks, stat_new, stat_abort, stat_ack, stat_wrap, stat_reset);
    $finish;
  end

endmodule
