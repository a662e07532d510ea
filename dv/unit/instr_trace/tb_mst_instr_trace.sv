// Unit test of the trace buffer storage: reads during capture at every distance from the writer.
`timescale 1ns / 1ps

module tb_mst_instr_trace;

  localparam int DEPTH = 4096;
  localparam int READS = 6000;
  localparam int WATCHDOG_CYCLES = 200_000;

  localparam logic [15:0] TR_CTRL = 16'h00;
  localparam logic [15:0] TR_WRITE_INDEX = 16'h0c;
  localparam logic [15:0] TR_READ_INDEX = 16'h40;
  localparam logic [15:0] TR_DATA0 = 16'h44;
  localparam logic [15:0] TR_DATA1 = 16'h48;
  localparam logic [15:0] TR_DATA2 = 16'h4c;
  localparam logic [15:0] TR_DATA3 = 16'h50;

  logic         clk = 1'b0;
  logic         rst = 1'b1;
  logic         random_valid = 1'b0;
  bit           directed = 1'b0;  // events only where a directed read places them
  bit           directed_valid = 1'b0;
  wire          evt_valid = directed ? directed_valid : random_valid;
  logic [127:0] evt_entry = '0;
  logic         reg_req = 1'b0;
  logic         reg_we = 1'b0;
  logic [ 19:0] reg_addr = '0;
  logic [ 31:0] reg_wdata = '0;
  logic [  3:0] reg_wstrb = '0;
  wire          trace_reg_ack;
  wire  [ 31:0] trace_reg_rdata;
  wire          trace_reg_err;

  int           cycle = 0;
  int           checks = 0;
  int           reads_near = 0;
  int           reads_waiting_pair = 0;
  int           reads_held = 0;
  int           reads_on_capture = 0;

  always #1.28 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  mst_instr_trace #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .evt_valid      (evt_valid),
      .evt_time       (evt_entry[127:64]),
      .evt_type       (evt_entry[63:60]),
      .evt_tag        (evt_entry[59:58]),
      .evt_session    (evt_entry[57:52]),
      .evt_order_id   (evt_entry[51:36]),
      .evt_status     (evt_entry[35:32]),
      .evt_data       (evt_entry[31:0]),
      .evt_dropped    (1'b0),
      .reg_req        (reg_req),
      .reg_we         (reg_we),
      .reg_addr       (reg_addr),
      .reg_wdata      (reg_wdata),
      .reg_wstrb      (reg_wstrb),
      .reg_sel_trace  (1'b1),
      .trace_reg_ack  (trace_reg_ack),
      .trace_reg_rdata(trace_reg_rdata),
      .trace_reg_err  (trace_reg_err)
  );

  // REFERENCE
  // Recording runs from reset with no trigger, so event n goes to entry n modulo DEPTH. A read
  // returns the entry as it is on its DATA0 edge, before any capture on that edge.
  logic [127:0] model[DEPTH];
  int           write_index = 0;
  int           read_index = 0;
  logic [127:0] read_expect;
  bit           fetch_edge = 1'b0;
  bit           pair_done_last = 1'b0;

  always @(posedge clk) begin
    if (fetch_edge) begin
      read_expect = model[read_index];
      if (pair_done_last) reads_waiting_pair++;
      if (evt_valid) reads_on_capture++;
      if (write_index % 2 == 1 && read_index == write_index - 1) reads_held++;
    end
    pair_done_last = evt_valid && !rst && write_index % 2 == 1;
    if (evt_valid && !rst) begin
      model[write_index] = evt_entry;
      write_index = (write_index + 1) % DEPTH;
    end
  end

  // STIMULUS
  // Events come in bursts with gaps, so that captures stop on even and odd entries.
  always @(posedge clk) begin
    random_valid <= !rst && ($urandom_range(0, 9) < 7);
    evt_entry <= {$urandom, $urandom, $urandom, $urandom};
  end

  // In directed mode an event is captured on the DATA0 edge only when capture_on_fetch is set,
  // and an event placed before the access is held for one edge.
  bit capture_on_fetch = 1'b0;

  task automatic access(input bit write, input logic [15:0] offset, input logic [31:0] value,
                        output logic [31:0] data);
    @(negedge clk);
    reg_req   = 1'b1;
    reg_we    = write;
    reg_addr  = {4'h7, offset};
    reg_wdata = value;
    reg_wstrb = 4'hf;
    fetch_edge = !write && offset == TR_DATA0;
    directed_valid = fetch_edge && capture_on_fetch;
    @(negedge clk);
    reg_req    = 1'b0;
    fetch_edge = 1'b0;
    directed_valid = 1'b0;
    while (!trace_reg_ack) @(negedge clk);
    if (trace_reg_err) $error("SLVERR at offset %h", offset);
    data = trace_reg_rdata;
  endtask

  task automatic read_entry(input int index);
    logic [31:0] word[4];
    logic [31:0] unused;
    access(1'b1, TR_READ_INDEX, index, unused);
    read_index = index;
    repeat ($urandom_range(0, 3)) @(negedge clk);
    access(1'b0, TR_DATA0, 0, word[0]);
    access(1'b0, TR_DATA1, 0, word[1]);
    access(1'b0, TR_DATA2, 0, word[2]);
    access(1'b0, TR_DATA3, 0, word[3]);
    if ({word[3], word[2], word[1], word[0]} !== read_expect)
      $error("entry %0d read %h, reference %h", index, {word[3], word[2], word[1], word[0]},
             read_expect);
    checks++;
  endtask

  // DIRECTED READS
  // Each read is placed against the reference's write index, and the reach counters must show
  // exactly the cases that the placement aims at.
  task automatic read_directed(input string name, input int index, input bit pair_before,
                               input bit capture, input bit expect_pair, input bit expect_held);
    int pair_count = reads_waiting_pair;
    int held_count = reads_held;
    int capture_count = reads_on_capture;
    logic [31:0] word[4];
    logic [31:0] unused;
    access(1'b1, TR_READ_INDEX, index, unused);
    read_index = index;
    directed_valid = pair_before;
    capture_on_fetch = capture;
    access(1'b0, TR_DATA0, 0, word[0]);
    capture_on_fetch = 1'b0;
    access(1'b0, TR_DATA1, 0, word[1]);
    access(1'b0, TR_DATA2, 0, word[2]);
    access(1'b0, TR_DATA3, 0, word[3]);
    if ({word[3], word[2], word[1], word[0]} !== read_expect)
      $error("%s: entry %0d read %h, reference %h", name, index,
             {word[3], word[2], word[1], word[0]}, read_expect);
    checks++;
    if (reads_waiting_pair - pair_count != int'(expect_pair) ||
        reads_held - held_count != int'(expect_held) ||
        reads_on_capture - capture_count != int'(capture))
      $error("%s: read of entry %0d met waiting pair %0d, held entry %0d, capture %0d", name,
             index, reads_waiting_pair - pair_count, reads_held - held_count,
             reads_on_capture - capture_count);
  endtask

  // One event if needed, so that the write index has the given parity, then two quiet edges.
  task automatic align_writer(input int parity);
    @(negedge clk);
    if (write_index % 2 != parity) begin
      directed_valid = 1'b1;
      @(negedge clk);
      directed_valid = 1'b0;
    end
    repeat (2) @(negedge clk);
  endtask

  task automatic directed_reads();
    int pair_index;
    @(negedge clk);
    directed = 1'b1;
    directed_valid = 1'b0;

    // held entry
    align_writer(1);
    read_directed("held entry", write_index - 1, 1'b0, 1'b0, 1'b0, 1'b1);
    align_writer(1);
    read_directed("held entry as its pair is captured", write_index - 1, 1'b0, 1'b1, 1'b0, 1'b1);

    // waiting pair, read from the pair register and from the RAM behind it
    align_writer(1);
    read_directed("even half of a waiting pair", write_index - 1, 1'b1, 1'b0, 1'b1, 1'b0);
    align_writer(1);
    read_directed("odd half of a waiting pair", write_index, 1'b1, 1'b0, 1'b1, 1'b0);
    align_writer(1);
    pair_index = write_index - 1;
    read_directed("other entry beside a waiting pair", (write_index + DEPTH - 6) % DEPTH, 1'b1,
                  1'b0, 1'b1, 1'b0);
    read_directed("deferred pair, even half", pair_index, 1'b0, 1'b0, 1'b0, 1'b0);
    read_directed("deferred pair, odd half", pair_index + 1, 1'b0, 1'b0, 1'b0, 1'b0);
    align_writer(1);
    read_directed("waiting pair with a capture", write_index, 1'b1, 1'b1, 1'b1, 1'b0);

    // capture over the entry being read
    align_writer(0);
    read_directed("even entry overwritten on the read edge", write_index, 1'b0, 1'b1, 1'b0, 1'b0);
    align_writer(1);
    read_directed("odd entry overwritten on the read edge", write_index, 1'b0, 1'b1, 1'b0, 1'b0);

    @(negedge clk);
    directed = 1'b0;
  endtask

  initial begin
    logic [31:0] value;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (DEPTH + 200) @(posedge clk);
    for (int i = 0; i < READS; i++) begin
      access(1'b0, TR_WRITE_INDEX, 0, value);
      if ($urandom_range(0, 3) == 0) begin
        read_entry($urandom_range(0, DEPTH - 1));
      end else begin
        reads_near++;
        read_entry((int'(value) - $urandom_range(1, 4) + DEPTH) % DEPTH);
      end
    end
    directed_reads();
    if (reads_waiting_pair == 0 || reads_held == 0 || reads_on_capture == 0)
      $error("reads never met a waiting pair (%0d), the held entry (%0d) or a capture (%0d)",
             reads_waiting_pair, reads_held, reads_on_capture);
    $display("PASS tb_mst_instr_trace: %0d checks, %0d near the writer, %0d on a waiting pair, %0d of the held entry, %0d on a capture edge",
             checks, reads_near, reads_waiting_pair, reads_held, reads_on_capture);
    $finish;
  end

endmodule
