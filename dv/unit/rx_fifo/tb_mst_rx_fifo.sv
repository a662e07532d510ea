`timescale 1ns / 1ps

module tb_mst_rx_fifo;

  localparam real CLK_HALF = 1.28;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int ROWS = 512;
  localparam int SLOTS = 32;
  localparam int SEGMENTS = 6000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_bus = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // DUT
  logic wr_valid = 1'b0;
  logic [6:0] wr_offset = '0;
  logic [255:0] wr_data = '0;
  logic [9:0] free_rows;
  logic alloc_valid = 1'b0;
  logic [6:0] alloc_rows = '0;
  logic slot_free;
  logic [4:0] alloc_slot;
  logic pub_valid = 1'b0;
  logic [4:0] pub_slot = '0;
  logic pub_keep = 1'b0;
  logic [5:0] pub_session = '0;
  logic eng_valid = 1'b0;
  logic [5:0] eng_handle = '0;
  logic eng_commit = 1'b0;
  logic [10:0] eng_trim = '0;
  logic [10:0] eng_len = '0;
  logic [31:0] eng_seq = '0;
  logic c2h_valid;
  logic c2h_ready;
  logic ready_draw = 1'b0;
  logic answer_reg = 1'b0;
  logic dma_release;
  logic [127:0] c2h_data;
  logic [15:0] c2h_keep;
  logic c2h_last;
  logic [5:0] c2h_session;
  logic [10:0] c2h_len;
  logic [31:0] c2h_seq;

  mst_rx_fifo #(
      .ROWS (ROWS),
      .SLOTS(SLOTS)
  ) u_dut (
      .clk                (clk),
      .rst                (rst),
      .rst_bus            (rst_bus),
      .prs_rxf_wr_valid   (wr_valid),
      .prs_rxf_wr_offset  (wr_offset),
      .prs_rxf_wr_data    (wr_data),
      .rxf_free_rows      (free_rows),
      .prs_rxf_alloc_valid(alloc_valid),
      .prs_rxf_alloc_rows (alloc_rows),
      .rxf_slot_free      (slot_free),
      .rxf_alloc_slot     (alloc_slot),
      .prs_rxf_pub_valid  (pub_valid),
      .prs_rxf_pub_slot   (pub_slot),
      .prs_rxf_pub_keep   (pub_keep),
      .prs_rxf_pub_session(pub_session),
      .eng_rxc_valid      (eng_valid),
      .eng_rxc_handle     (eng_handle),
      .eng_rxc_commit     (eng_commit),
      .eng_rxc_trim_front (eng_trim),
      .eng_rxc_len        (eng_len),
      .eng_rxc_seq        (eng_seq),
      .rxf_c2h_valid      (c2h_valid),
      .rxf_c2h_ready      (c2h_ready),
      .rxf_c2h_data       (c2h_data),
      .rxf_c2h_keep       (c2h_keep),
      .rxf_c2h_last       (c2h_last),
      .rxf_c2h_session    (c2h_session),
      .rxf_c2h_len        (c2h_len),
      .rxf_c2h_seq        (c2h_seq),
      .dma_rxf_release    (dma_release)
  );

  int checks = 0;
  int errors = 0;
  int overflow_drops = 0;
  int published = 0;
  int dropped = 0;
  int committed = 0;
  int discarded = 0;
  int trimmed_away = 0;
  int delivered = 0;
  int stall_percent = 20;
  int answer_min = 0;  // DMA round trip from an entry's last beat to its header answer
  int answer_max = 30;
  int answered = 0;
  int redelivered = 0;
  int bus_resets = 0;
  bit run = 1'b1;
  bit start_now = 1'b0;
  bit hold_answers = 1'b0;  // the DMA model answers no header
  bit force_keep = 1'b0;  // the parser model keeps every segment
  int pick_plan[$];  // engine decisions to take in order before random ones

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%s", what);
    end
  endtask

  class segment_t;
    int slot;
    int session;
    bit keep;
    int unsigned publish_at;
    logic [31:0] seq;
    byte unsigned payload[$];
  endclass

  class delivery_t;
    int session;
    logic [31:0] seq;
    byte unsigned data[$];
  endclass

  segment_t  publish_queue [$];
  segment_t  decide_queue  [$];
  delivery_t delivery_queue[$];

  // PARSER MODEL
  // Writes one row a cycle within the free space, allocates a slot at the
  // end, and publishes the verdict a few cycles later as the parser does.
  task automatic write_segment(int length, int gap);
    segment_t s = new;
    int rows = (length + 31) / 32;
    bit overflow = 1'b0;
    for (int i = 0; i < length; i++) s.payload.push_back($urandom);
    for (int row = 0; row < rows; row++) begin
      if (start_now) start_now = 1'b0;
      else @(negedge clk);
      alloc_valid = 1'b0;
      if (row < free_rows && !overflow) begin
        wr_valid  = 1'b1;
        wr_offset = row[6:0];
        for (int b = 0; b < 32; b++) begin
          wr_data[b*8+:8] = (row * 32 + b < length) ? s.payload[row*32+b] : 8'($urandom);
        end
      end else begin
        wr_valid = 1'b0;
        overflow = 1'b1;
      end
    end
    @(negedge clk);
    wr_valid = 1'b0;
    if (!overflow && slot_free) begin
      alloc_valid = 1'b1;
      alloc_rows = rows[6:0];
      s.slot = alloc_slot;
      s.session = $urandom_range(0, 63);
      s.keep = force_keep || ($urandom_range(0, 4) != 0);
      s.seq = $urandom;
      s.publish_at = cycle + $urandom_range(3, 16);
      publish_queue.push_back(s);
    end else begin
      overflow_drops++;
    end
    @(negedge clk);
    alloc_valid = 1'b0;
    repeat (gap) @(negedge clk);
  endtask

  always @(negedge clk) begin
    pub_valid <= 1'b0;
    if (!rst && publish_queue.size() != 0 && publish_queue[0].publish_at <= cycle) begin
      automatic segment_t s = publish_queue.pop_front();
      pub_valid <= 1'b1;
      pub_slot <= s.slot[4:0];
      pub_keep <= s.keep;
      pub_session <= s.session[5:0];
      if (s.keep) begin
        published++;
        decide_queue.push_back(s);
      end else begin
        dropped++;
      end
    end
  end

  // ENGINE MODEL
  // Decisions follow publication order. Empty handles are sent as well and
  // must be ignored.
  always @(negedge clk) begin
    eng_valid <= 1'b0;
    if (!rst && $urandom_range(0, 2) == 0) begin
      if (decide_queue.size() != 0 && $urandom_range(0, 3) != 0) begin
        automatic segment_t s = decide_queue.pop_front();
        automatic int length = s.payload.size();
        automatic int trim = 0;
        automatic int deliver = length;
        automatic int pick = (pick_plan.size() != 0) ? pick_plan.pop_front() : $urandom_range(0, 9);
        automatic bit commit = (pick < 7);
        if (pick == 5) begin
          trim = length;
          deliver = 0;
        end else if (pick == 6 || pick == 4) begin
          trim = $urandom_range(0, length);
          deliver = $urandom_range(0, length - trim);
        end
        eng_valid <= 1'b1;
        eng_handle <= {1'b0, s.slot[4:0]};
        eng_commit <= commit;
        eng_trim <= trim[10:0];
        eng_len <= deliver[10:0];
        eng_seq <= s.seq + trim;
        if (commit && deliver != 0) begin
          automatic delivery_t d = new;
          d.session = s.session;
          d.seq = s.seq + trim;
          for (int i = 0; i < deliver; i++) d.data.push_back(s.payload[trim+i]);
          delivery_queue.push_back(d);
          committed++;
        end else if (commit) begin
          trimmed_away++;
        end else begin
          discarded++;
        end
      end else if ($urandom_range(0, 3) == 0) begin
        eng_valid <= 1'b1;
        eng_handle <= {1'b1, 5'($urandom)};
        eng_commit <= 1'b1;
        eng_trim <= 11'd0;
        eng_len <= 11'd0;
      end
    end
  end

  // HOST AND DMA MODEL
  // The DMA takes no beat and answers no header while rst_bus is high. It answers headers in
  // entry order, a random round trip after the last beat. A bus reset forgets the entries not
  // yet answered, and they are expected again, ahead of the rest and in their order.
  class answer_t;
    delivery_t entry;
    int unsigned answer_at;
  endclass

  byte unsigned received[$];
  answer_t answer_queue[$];

  always @(negedge clk) begin
    ready_draw <= ($urandom_range(0, 99) >= stall_percent);
  end

  assign c2h_ready   = ready_draw && !rst_bus;
  assign dma_release = answer_reg && !rst_bus;

  always @(posedge clk) begin
    if (rst) begin
      received.delete();
      answer_queue.delete();
      answer_reg <= 1'b0;
    end else if (rst_bus) begin
      for (int i = answer_queue.size() - 1; i >= 0; i--) begin
        delivery_queue.push_front(answer_queue[i].entry);
        redelivered++;
      end
      answer_queue.delete();
      received.delete();
      answer_reg <= 1'b0;
    end else begin
      if (dma_release) begin
        void'(answer_queue.pop_front());
        answered++;
      end
      answer_reg <= !hold_answers && answer_queue.size() > (dma_release ? 1 : 0) &&
          answer_queue[dma_release ? 1 : 0].answer_at <= cycle;
      if (c2h_valid && c2h_ready) begin
        for (int i = 0; i < 16; i++) begin
          if (c2h_keep[i]) received.push_back(c2h_data[i*8+:8]);
        end
        if (c2h_last) begin
          if (delivery_queue.size() == 0) begin
            check(0, "C2H segment with none expected");
          end else begin
            automatic delivery_t d = delivery_queue.pop_front();
            automatic answer_t a = new;
            check(c2h_session == d.session && c2h_seq == d.seq && c2h_len == d.data.size(),
                  $sformatf(
                  "C2H header session %0d seq %h len %0d, expected %0d %h %0d",
                  c2h_session,
                  c2h_seq,
                  c2h_len,
                  d.session,
                  d.seq,
                  d.data.size()
                  ));
            check(received == d.data, $sformatf(
                  "C2H payload of %0d bytes differs (%0d received)", d.data.size(), received.size()
                  ));
            delivered++;
            a.entry = d;
            a.answer_at = cycle + $urandom_range(answer_min, answer_max);
            answer_queue.push_back(a);
          end
          received.delete();
        end
      end
    end
  end

  task automatic traffic(int segments, int max_length);
    for (int i = 0; i < segments && run; i++) begin
      int length;
      case ($urandom_range(
          0, 3
      ))
        0: length = $urandom_range(1, 32);
        1: length = $urandom_range(33, 200);
        default: length = $urandom_range(1, max_length);
      endcase
      write_segment(length, $urandom_range(0, 6));
    end
  endtask

  task automatic drain();
    int quiet = 0;
    while (quiet < 100) begin
      @(negedge clk);
      if (publish_queue.size() == 0 && decide_queue.size() == 0 &&
          delivery_queue.size() == 0 && answer_queue.size() == 0 && !c2h_valid &&
          free_rows == ROWS)
        quiet++;
      else quiet = 0;
    end
  endtask

  // BUS RESET IN ONE PHASE OF AN ENTRY
  // Traffic runs with a long header round trip, and rst_bus comes once the phase is reached:
  // 1 headers of four or more entries outstanding between entries, 2 beats of an entry taken
  // with two or more entries outstanding, 3 on the edge of a header answer, 4 with an answer
  // counted and its entry held behind a discarded one at the release position. Every entry not answered must come again, whole
  // and in order, and none that was answered.
  function automatic bit phase_reached(int phase);
    case (phase)
      1: return answer_queue.size() >= 4 && received.size() == 0;
      2: return answer_queue.size() >= 2 && received.size() != 0;
      3: return answer_reg && answer_queue.size() >= 2;
      default: return u_dut.answered_reg != 0 && !u_dut.release_entry;
    endcase
  endfunction

  task automatic bus_reset_in_phase(int phase);
    int held;
    int redelivered_before = redelivered;
    int answered_before;
    bit reached = 1'b0;
    bit traffic_done = 1'b0;
    answer_min = (phase == 4) ? 0 : 100;
    answer_max = (phase == 4) ? 40 : 300;
    stall_percent = 10;
    fork
      begin
        traffic(200, (phase == 4) ? 200 : 1460);
        traffic_done = 1'b1;
      end
      begin
        do @(negedge clk); while (!phase_reached(phase) && !traffic_done);
        if (!traffic_done) begin
          reached = 1'b1;
          held = answer_queue.size();
          answered_before = answered;
          rst_bus = 1'b1;
          repeat ($urandom_range(1, 3)) @(negedge clk);
          rst_bus = 1'b0;
          bus_resets++;
          check(answered == answered_before, $sformatf("phase %0d: header answered in rst_bus",
                                                       phase));
          check(redelivered - redelivered_before == held, $sformatf(
                "phase %0d: %0d entries expected again, %0d outstanding", phase,
                redelivered - redelivered_before, held));
        end
      end
    join
    check(reached, $sformatf("bus reset phase %0d not reached", phase));
    answer_min = 0;
    answer_max = 30;
    drain();
  endtask

  int rewind_waits = 0;
  always @(posedge clk) if (!rst && u_dut.rewind_wait_reg) rewind_waits++;

  // BUS RESET OF ONE EDGE WHILE ANSWERED ENTRIES ARE RELEASED
  // Entries A, X, Y, B and C are decided in that order, X and Y discarded, and A, B and C are
  // delivered with their answers held. The host then stops, so later entries are read into the
  // FIFO's queues and one waits at the read position. The answers come on consecutive edges and
  // the passes of X and Y delay the release, so two answered entries are still held when rst_bus
  // is raised for exactly one edge. The FIFO must start no read until the rewind, so the entries
  // after C come again from the first, whole and in order, and A, B and C never again.
  task automatic bus_reset_in_rewind_wait();
    int waits_before = rewind_waits;
    int watch = 0;
    bit reached = 1'b0;
    answer_min = 0;
    answer_max = 0;
    stall_percent = 0;
    hold_answers = 1'b1;
    force_keep = 1'b1;
    pick_plan = '{0, 8, 8, 0, 0};
    for (int i = 0; i < 5; i++) write_segment($urandom_range(1, 32), 0);
    while (answer_queue.size() != 3 && watch < 2000) begin
      @(negedge clk);
      watch++;
    end
    check(answer_queue.size() == 3 && decide_queue.size() == 0, "A, B and C delivered");
    stall_percent = 100;
    pick_plan = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    for (int i = 0; i < 10; i++) write_segment($urandom_range(1, 32), 0);
    while ((pick_plan.size() != 0 || decide_queue.size() != 0) && watch < 4000) begin
      @(negedge clk);
      watch++;
    end
    repeat (20) @(negedge clk);
    check(u_dut.read_ptr_reg != u_dut.alloc_ptr_reg && u_dut.slot_decided_reg[u_dut.read_slot],
          "a decided entry waits at the read position");
    hold_answers = 1'b0;
    force_keep = 1'b0;
    watch = 0;
    while (u_dut.answered_reg < 2 && watch < 100) begin
      @(negedge clk);
      watch++;
    end
    if (u_dut.answered_reg >= 2) begin
      reached = 1'b1;
      rst_bus = 1'b1;
      stall_percent = 0;
      @(negedge clk);
      rst_bus = 1'b0;
      bus_resets++;
    end
    check(reached, "two answered entries held at a bus reset");
    drain();
    check(rewind_waits > waits_before, "the rewind waited after a one-edge bus reset");
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // first access on the cycle out of reset
    start_now = 1'b1;
    write_segment(40, 0);
    traffic(SEGMENTS, 1460);
    drain();

    // the host stops, the FIFO fills and later segments are dropped
    stall_percent = 100;
    traffic(400, 1460);
    check(overflow_drops > 0, "no segment dropped on a full FIFO");
    stall_percent = 30;
    drain();

    // no backpressure, short segments
    stall_percent = 0;
    traffic(SEGMENTS / 2, 64);
    drain();

    // bus reset between entries with nothing outstanding, then in each phase of an entry
    @(negedge clk);
    rst_bus = 1'b1;
    @(negedge clk);
    rst_bus = 1'b0;
    check(!c2h_valid && free_rows == ROWS, "bus reset of an empty FIFO");
    traffic(100, 1460);
    drain();
    for (int round = 0; round < 3; round++) begin
      for (int phase = 1; phase <= 4; phase++) bus_reset_in_phase(phase);
    end
    check(rewind_waits > 0, "no rewind waited for an answered entry");
    bus_reset_in_rewind_wait();
    answer_min = 0;
    answer_max = 30;
    stall_percent = 20;

    // reset in mid-traffic, with rows, decisions and beats in flight
    stall_percent = 50;
    fork
      traffic(300, 1460);
      begin
        repeat (3000) @(negedge clk);
        rst = 1'b1;
        run = 1'b0;
      end
    join
    @(negedge clk);
    wr_valid = 1'b0;
    alloc_valid = 1'b0;
    publish_queue.delete();
    decide_queue.delete();
    delivery_queue.delete();
    repeat (2) @(negedge clk);
    check(free_rows == ROWS && slot_free && !c2h_valid, "empty in reset");
    rst = 1'b0;
    run = 1'b1;
    start_now = 1'b1;
    write_segment(100, 0);
    traffic(1000, 1460);
    drain();

    $display("segments: %0d published, %0d dropped by verdict, %0d dropped for room", published,
             dropped, overflow_drops);
    $display("decisions: %0d committed, %0d trimmed away, %0d discarded; %0d delivered", committed,
             trimmed_away, discarded, delivered);
    $display("bus resets: %0d, %0d entries delivered again", bus_resets, redelivered);
    check(delivered > 1000, "too few deliveries");
    if (errors != 0) $fatal(1, "FAIL: %0d of %0d checks failed", errors, checks);
    $display("PASS tb_mst_rx_fifo: %0d checks", checks);
    $finish;
  end

endmodule
