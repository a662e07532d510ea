// Unit test of the one's-complement adders, carry-save trees and receive accumulator.
`timescale 1ns / 1ps

module tb_mst_checksum;

  `include "mst_csum_func.vh"

  localparam integer LANES_PAR = 16;  // adders checked in parallel
  localparam integer MAX_N = 16;
  localparam integer WATCHDOG_CYCLES = 2_000_000;

  integer checks = 0;
  integer errors = 0;

  // SERIAL REFERENCE
  // Plain RFC 1071 sum: add in a wide integer, then fold the carries back until none is left.
  function automatic [15:0] ref_fold(input longint unsigned total);
    longint unsigned value;
    begin
      value = total;
      while (value > 64'hffff) value = (value & 64'hffff) + (value >> 16);
      ref_fold = value[15:0];
    end
  endfunction

  function automatic [15:0] ref_add(input [15:0] a, input [15:0] b);
    ref_add = ref_fold(longint'(a) + longint'(b));
  endfunction

  task automatic check16(input string what, input [15:0] got, input [15:0] expected);
    checks++;
    if (got !== expected) begin
      errors++;
      if (errors < 20) $error("%s: got %h expected %h", what, got, expected);
    end
  endtask

  // TWO-OPERAND ADDERS
  logic [15:0] add_a[LANES_PAR];
  logic [15:0] add_b[LANES_PAR];
  wire [15:0] add_sum[LANES_PAR];
  logic [63:0] wide_a;
  logic [63:0] wide_b;
  wire [63:0] wide_sum;

  for (genvar i = 0; i < LANES_PAR; i++) begin : g_add
    mst_csum_add16 u_dut (
        .a  (add_a[i]),
        .b  (add_b[i]),
        .sum(add_sum[i])
    );
  end

  mst_csum_add16 #(
      .WIDTH(64)
  ) u_add64 (
      .a  (wide_a),
      .b  (wide_b),
      .sum(wide_sum)
  );

  // CARRY-SAVE TREES, ONE PER OPERAND COUNT
  logic [MAX_N*16-1:0] csa_operands;
  wire  [        15:0] csa_sum      [2:MAX_N];

  for (genvar n = 2; n <= MAX_N; n++) begin : g_csa
    mst_csum_csa #(
        .N    (n),
        .WIDTH(16)
    ) u_dut (
        .operands(csa_operands[n*16-1:0]),
        .sum     (csa_sum[n])
    );
  end

  // ACCUMULATOR
  logic        clk = 1'b0;
  logic        rst;
  logic        in_valid;
  logic        in_first;
  logic        in_last;
  logic [63:0] in_data;
  logic [ 7:0] in_keep;
  wire         out_valid;
  wire  [15:0] out_sum;

  always #1.28 clk = ~clk;

  mst_csum_acc64 u_acc (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_last  (in_last),
      .in_data  (in_data),
      .in_keep  (in_keep),
      .out_valid(out_valid),
      .out_sum  (out_sum)
  );

  // WATCHDOG
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // ADDER PAIRS
  logic [15:0] pair_a[$];
  logic [15:0] pair_b[$];

  task automatic flush_pairs();
    while (pair_a.size() > 0) begin
      int count;
      count = (pair_a.size() < LANES_PAR) ? pair_a.size() : LANES_PAR;
      for (int i = 0; i < LANES_PAR; i++) begin
        add_a[i] = (i < count) ? pair_a[i] : 16'h0;
        add_b[i] = (i < count) ? pair_b[i] : 16'h0;
      end
      #1;
      for (int i = 0; i < count; i++) begin
        checks++;
        if (add_sum[i] !== ref_add(add_a[i], add_b[i])) begin
          errors++;
          if (errors < 20)
            $error(
                "add16 %h + %h: got %h expected %h",
                add_a[i],
                add_b[i],
                add_sum[i],
                ref_add(
                    add_a[i], add_b[i]
                )
            );
        end
      end
      for (int i = 0; i < count; i++) begin
        void'(pair_a.pop_front());
        void'(pair_b.pop_front());
      end
    end
  endtask

  task automatic push_pair(input [15:0] a, input [15:0] b);
    pair_a.push_back(a);
    pair_b.push_back(b);
    if (pair_a.size() >= 4096) flush_pairs();
  endtask

  task automatic test_add16();
    logic [15:0] strata[$];
    logic [15:0] b;
    int start_checks;
    start_checks = checks;

    // Stratified b values: edges, single bits, single holes, patterns, and random fill.
    strata = '{
        16'h0000,
        16'h0001,
        16'hffff,
        16'hfffe,
        16'h8000,
        16'h7fff,
        16'h5555,
        16'haaaa,
        16'h00ff,
        16'hff00,
        16'h0f0f,
        16'hf0f0,
        16'h8001,
        16'h7ffe
    };
    for (int k = 0; k < 16; k++) begin
      strata.push_back(16'h1 << k);
      strata.push_back(~(16'h1 << k));
    end
    while (strata.size() < 64) strata.push_back($urandom());

    foreach (strata[s]) for (int a = 0; a < 65536; a++) push_pair(a[15:0], strata[s]);

    // Every pair that sums to 0xffff, and every pair that sums to exactly 0x10000.
    for (int a = 0; a < 65536; a++) begin
      push_pair(a[15:0], ~a[15:0]);
      push_pair(a[15:0], 16'(17'h10000 - a));
    end

    // Random carry-out pairs.
    for (int k = 0; k < 200000; k++) begin
      logic [15:0] a;
      a = $urandom();
      b = 16'(17'h10000 - a + ($urandom() % (32'(a) + 1)));
      push_pair(a, b);
    end
    flush_pairs();
    $display("add16: %0d pairs checked", checks - start_checks);
  endtask

  // 64-BIT INSTANCE
  task automatic test_add64();
    longint unsigned expected;
    bit [64:0] total;
    for (int k = 0; k < 20000; k++) begin
      case (k % 5)
        0: begin
          wide_a = {$urandom(), $urandom()};
          wide_b = ~wide_a;
        end
        1: begin
          wide_a = {$urandom(), $urandom()};
          wide_b = 64'h0 - wide_a;
        end
        2: begin
          wide_a = 64'hffff_ffff_ffff_ffff;
          wide_b = {$urandom(), $urandom()} & {64{k[3]}};
        end
        default: begin
          wide_a = {$urandom(), $urandom()};
          wide_b = {$urandom(), $urandom()};
        end
      endcase
      #1;
      total = {1'b0, wide_a} + {1'b0, wide_b};
      expected = total[63:0] + total[64];
      checks++;
      if (wide_sum !== expected) begin
        errors++;
        $error("add64 %h + %h: got %h expected %h", wide_a, wide_b, wide_sum, expected);
      end
    end
  endtask

  // CARRY-SAVE TREES
  function automatic logic [15:0] pick_operand(input int mode);
    case (mode)
      0: pick_operand = 16'h0000;
      1: pick_operand = 16'hffff;
      2: pick_operand = 16'h0001;
      3: pick_operand = 16'h8000;
      default: pick_operand = $urandom();
    endcase
  endfunction

  task automatic test_csa();
    longint unsigned total;
    for (int k = 0; k < 40000; k++) begin
      int mode;
      mode = $urandom_range(0, 7);
      for (int i = 0; i < MAX_N; i++) begin
        if (mode == 0) csa_operands[i*16+:16] = 16'h0;
        else if (mode == 1) csa_operands[i*16+:16] = 16'hffff;
        else csa_operands[i*16+:16] = pick_operand($urandom_range(0, 9));
      end

      // Make the first n-1 operands cancel against the last one for a multiple of 0xffff.
      if (mode == 2) begin
        int n;
        n = $urandom_range(2, MAX_N);
        total = 0;
        for (int i = 0; i < n - 1; i++) total += csa_operands[i*16+:16];
        csa_operands[(n-1)*16+:16] = ~ref_fold(total);
      end
      #1;
      for (int n = 2; n <= MAX_N; n++) begin
        total = 0;
        for (int i = 0; i < n; i++) total += csa_operands[i*16+:16];
        check16($sformatf("csa N=%0d", n), csa_sum[n], ref_fold(total));
      end
    end
  endtask

  // HELPER FUNCTIONS
  task automatic test_functions();
    for (int k = 0; k < 100000; k++) begin
      logic [15:0] old_word;
      logic [15:0] new_word;
      logic [15:0] rest;
      logic [15:0] full;
      old_word = (k % 7 == 0) ? 16'h0 : $urandom();
      new_word = (k % 5 == 0) ? old_word : $urandom();
      rest = (k % 11 == 0) ? 16'h0 : $urandom();
      check16("rot8", mst_csum_rot8(old_word), ref_fold(longint'(old_word) << 8));
      check16("eac16", mst_csum_eac16(old_word, new_word), ref_add(old_word, new_word));
      check16("update", mst_csum_update(old_word, new_word), ref_add(~old_word, new_word));

      // Incremental update agrees with recomputation modulo 0xffff.
      full = ref_add(mst_csum_eac16(rest, old_word), mst_csum_update(old_word, new_word));
      checks++;
      if ((full % 16'hffff) != (ref_add(rest, new_word) % 16'hffff)) begin
        errors++;
        $error("RFC 1624 update of %h by %h on %h", old_word, new_word, rest);
      end
    end
  endtask

  // ACCUMULATOR STREAMS
  logic [15:0] acc_expected[$];
  longint acc_due[$];
  int acc_results = 0;

  always @(posedge clk) begin
    if (!rst && out_valid) begin
      if (acc_expected.size() == 0) begin
        errors++;
        $error("acc64: result %h with no stream outstanding", out_sum);
      end else begin
        check16("acc64 sum", out_sum, acc_expected[0]);
        checks++;
        if (cycle != acc_due[0]) begin
          errors++;
          $error("acc64: result at cycle %0d, expected %0d", cycle, acc_due[0]);
        end
        void'(acc_expected.pop_front());
        void'(acc_due.pop_front());
        acc_results++;
      end
    end
  end

  task automatic idle_inputs();
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last  = 1'b0;
    in_data  = {$urandom(), $urandom()};
    in_keep  = $urandom();
  endtask

  // Drives one stream. keep_mode 0: full words and a short last word, 1: random keep,
  // 2: keep from the pattern counter. A stream may be cut short by a reset.
  int pattern = 0;

  task automatic send_stream(input int words, input int keep_mode, input int gap_percent,
                             input int data_mode, input bit reset_inside);
    longint unsigned total;
    int reset_word;
    total = 0;
    reset_word = reset_inside ? $urandom_range(0, words - 1) : -1;
    for (int w = 0; w < words; w++) begin
      logic [63:0] data;
      logic [ 7:0] keep;
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        @(negedge clk);
        idle_inputs();
      end
      case (data_mode)
        0: data = {$urandom(), $urandom()};
        1: data = 64'h0;
        2: data = 64'hffff_ffff_ffff_ffff;
        default: data = {$urandom(), $urandom()} | {8{$urandom_range(0, 1) ? 8'hff : 8'h00}};
      endcase
      case (keep_mode)
        0: keep = (w == words - 1) ? 8'((9'h1 << $urandom_range(1, 8)) - 1) : 8'hff;
        1: keep = $urandom();
        default: begin
          keep = pattern[7:0];
          pattern++;
        end
      endcase

      // Byte-serial reference: byte i of the stream is the high byte of a word when i is even.
      for (int lane = 0; lane < 8; lane++) begin
        if (keep[lane]) total += longint'(data[lane*8+:8]) << ((lane % 2 == 0) ? 8 : 0);
      end
      @(negedge clk);
      in_valid = 1'b1;
      in_first = (w == 0);
      in_last  = (w == words - 1);
      in_data  = data;
      in_keep  = keep;
      // A reset also drops any result still in the fold pipeline.
      if (w == reset_word) begin
        rst = 1'b1;
        acc_expected.delete();
        acc_due.delete();
        @(negedge clk);
        rst = 1'b0;
        idle_inputs();
        return;
      end
    end
    acc_expected.push_back(ref_fold(total));
    acc_due.push_back(cycle + 3);
    @(negedge clk);
    idle_inputs();
  endtask

  // Sends with no gap between a last word and the next first word.
  task automatic send_streams_back_to_back(input int count);
    for (int s = 0; s < count; s++) begin
      longint unsigned total;
      int words;
      total = 0;
      words = $urandom_range(1, 4);
      for (int w = 0; w < words; w++) begin
        if (s != 0 || w != 0) @(negedge clk);
        in_valid = 1'b1;
        in_first = (w == 0);
        in_last  = (w == words - 1);
        in_data  = {$urandom(), $urandom()};
        in_keep  = $urandom();
        for (int lane = 0; lane < 8; lane++)
        if (in_keep[lane]) total += longint'(in_data[lane*8+:8]) << ((lane % 2 == 0) ? 8 : 0);
        if (in_last) begin
          acc_expected.push_back(ref_fold(total));
          acc_due.push_back(cycle + 3);
        end
      end
    end
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic test_acc64();
    int start_results;
    start_results = acc_results;

    // Every keep pattern, several times, across streams of mixed lengths.
    while (pattern < 1024) send_stream($urandom_range(1, 9), 2, 20, 0, 0);

    // Odd lengths and random keep.
    for (int s = 0; s < 600; s++) send_stream($urandom_range(1, 40), s % 2, 30, 3, 0);

    // Zero and 0xffff corners: all-zero data, all-ones data, and a single 0xff00 0x00ff pair.
    send_stream(3, 0, 0, 1, 0);
    send_stream(5, 1, 0, 2, 0);
    @(negedge clk);
    in_valid = 1;
    in_first = 1;
    in_last  = 1;
    in_data  = 64'h0000_0000_ff00_00ff;
    in_keep  = 8'hff;
    acc_expected.push_back(16'hffff);
    acc_due.push_back(cycle + 3);
    @(negedge clk);
    idle_inputs();

    // Back-to-back streams and resets inside streams.
    send_streams_back_to_back(200);
    for (int s = 0; s < 100; s++) send_stream($urandom_range(2, 12), 1, 10, 0, s % 3 == 0);
    repeat (6) @(negedge clk);
    if (acc_expected.size() != 0) begin
      errors++;
      $error("acc64: %0d results missing", acc_expected.size());
    end
    $display("acc64: %0d streams checked", acc_results - start_results);
  endtask

  // SEQUENCE
  initial begin
    rst = 1'b1;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // An access in the first cycle after reset.
    send_stream(1, 0, 0, 0, 0);

    test_functions();
    test_add64();
    test_csa();
    test_acc64();
    test_add16();

    if (errors != 0) $fatal(1, "FAIL tb_mst_checksum: %0d errors in %0d checks", errors, checks);
    $display("PASS tb_mst_checksum: %0d checks", checks);
    $finish;
  end

endmodule
