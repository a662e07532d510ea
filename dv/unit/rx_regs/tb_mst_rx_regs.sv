`timescale 1ns / 1ps

module tb_mst_rx_regs;

  localparam real CLK_HALF = 1.28;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int PARSER_COUNTERS = 21;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #(CLK_HALF) clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // DUT
  logic reg_req = 1'b0;
  logic reg_we = 1'b0;
  logic [19:0] reg_addr = '0;
  logic [31:0] reg_wdata = '0;
  logic [3:0] reg_wstrb = '0;
  logic reg_sel_rx = 1'b0;
  logic rx_reg_ack;
  logic [31:0] rx_reg_rdata;
  logic rx_reg_err;
  logic [15:0] cfg_cack_limit;
  logic [31:0] cfg_cack_interval;
  logic [15:0] cfg_rst_limit;
  logic [31:0] cfg_rst_interval;
  logic [31:0] reply_counts[4];
  logic [31:0] parser_counts[PARSER_COUNTERS];
  logic release_stb = 1'b0;
  int release_percent = 0;
  int unsigned entries_model = 0;  // header answers since rst, RX_ENTRIES is its low 16 bits
  int unsigned entries_at_request = 0;  // answers before the edge that samples a read

  mst_rx_regs u_dut (
      .dma_rxf_release     (release_stb),
      .clk                 (clk),
      .rst                 (rst),
      .reg_req             (reg_req),
      .reg_we              (reg_we),
      .reg_addr            (reg_addr),
      .reg_wdata           (reg_wdata),
      .reg_wstrb           (reg_wstrb),
      .reg_sel_rx          (reg_sel_rx),
      .rx_reg_ack          (rx_reg_ack),
      .rx_reg_rdata        (rx_reg_rdata),
      .rx_reg_err          (rx_reg_err),
      .cfg_cack_limit      (cfg_cack_limit),
      .cfg_cack_interval   (cfg_cack_interval),
      .cfg_rst_limit       (cfg_rst_limit),
      .cfg_rst_interval    (cfg_rst_interval),
      .eng_cnt_cack_sent   (reply_counts[0]),
      .eng_cnt_cack_dropped(reply_counts[1]),
      .rsp_cnt_sent        (reply_counts[2]),
      .rsp_cnt_dropped     (reply_counts[3]),
      .prs_cnt_frames      (parser_counts[0]),
      .prs_cnt_runt        (parser_counts[1]),
      .prs_cnt_bad         (parser_counts[2]),
      .prs_cnt_dmac        (parser_counts[3]),
      .prs_cnt_arp_reply   (parser_counts[4]),
      .prs_cnt_arp_request (parser_counts[5]),
      .prs_cnt_arp_other   (parser_counts[6]),
      .prs_cnt_etype       (parser_counts[7]),
      .prs_cnt_ip_hdr      (parser_counts[8]),
      .prs_cnt_ip_csum     (parser_counts[9]),
      .prs_cnt_frag        (parser_counts[10]),
      .prs_cnt_proto       (parser_counts[11]),
      .prs_cnt_ip_dst      (parser_counts[12]),
      .prs_cnt_tcp_hdr     (parser_counts[13]),
      .prs_cnt_tcp_csum    (parser_counts[14]),
      .prs_cnt_no_session  (parser_counts[15]),
      .prs_cnt_vlan        (parser_counts[16]),
      .prs_cnt_closed      (parser_counts[17]),
      .prs_cnt_fifo_full   (parser_counts[18]),
      .prs_cnt_sum_full    (parser_counts[19]),
      .prs_cnt_accepted    (parser_counts[20])
  );

  int checks = 0;
  int errors = 0;

  // HEADER ANSWERS OF THE DMA
  always @(negedge clk) release_stb <= !rst && ($urandom_range(0, 99) < release_percent);
  always @(posedge clk) begin
    if (rst) entries_model <= 0;
    else if (release_stb) entries_model <= entries_model + 1;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%s", what);
    end
  endtask

  // REGISTER MAP OF THE INTERFACE DOCUMENT
  typedef struct {
    bit writable;
    bit [31:0] mask;
    bit [31:0] reset;
  } reg_t;
  reg_t map[int];
  bit [31:0] model[int];

  // Counter offsets and the input that feeds each of them, by name in the document.
  int counter_input[int];

  function automatic void build_map();
    map[12'h000] = '{1'b1, 32'h0000_ffff, 32'd10};
    map[12'h004] = '{1'b1, 32'hffff_ffff, 32'd5_000_000};
    map[12'h008] = '{1'b1, 32'h0000_ffff, 32'd200};
    map[12'h00c] = '{1'b1, 32'hffff_ffff, 32'd1_000_000};
    for (int i = 0; i < 4; i++) begin
      map[12'h010+4*i] = '{1'b0, 32'hffff_ffff, 32'd0};
      counter_input[12'h010+4*i] = 100 + i;
    end
    // RX_FRAMES, RX_RUNT, RX_BAD, RX_DMAC, RX_ARP_REPLY, RX_ARP_REQUEST, RX_ARP_OTHER,
    // RX_ETYPE, RX_IP_HDR, RX_IP_CSUM, RX_FRAG, RX_PROTO, RX_IP_DST, RX_TCP_HDR, RX_TCP_CSUM,
    // RX_NO_SESSION, RX_VLAN, RX_CLOSED, RX_FIFO_FULL, RX_SUM_FULL, RX_ACCEPTED
    for (int i = 0; i < PARSER_COUNTERS; i++) begin
      map[12'h100+4*i] = '{1'b0, 32'hffff_ffff, 32'd0};
      counter_input[12'h100+4*i] = i;
    end
    map[12'h020] = '{1'b0, 32'h0000_ffff, 32'd0};
    counter_input[12'h020] = 200;
  endfunction

  function automatic bit [31:0] counter_value(int offset);
    int source = counter_input[offset];
    if (source == 200) return {16'd0, entries_at_request[15:0]};
    return (source >= 100) ? reply_counts[source-100] : parser_counts[source];
  endfunction

  task automatic access(input bit we, input bit [11:0] offset, input bit [31:0] wdata,
                        input bit [3:0] strobes, output bit [31:0] rdata, output bit err);
    int wait_cycles = 0;
    @(negedge clk);
    reg_req = 1'b1;
    reg_sel_rx = 1'b1;
    reg_we = we;
    reg_addr = 20'h02000 | {8'd0, offset} | 20'($urandom_range(0, 3));
    reg_wdata = wdata;
    reg_wstrb = strobes;
    entries_at_request = entries_model;
    @(negedge clk);
    reg_req = 1'b0;
    reg_sel_rx = 1'b0;
    reg_wdata = $urandom;
    while (!rx_reg_ack) begin
      check(wait_cycles < 8, "no answer");
      wait_cycles++;
      @(negedge clk);
    end
    rdata = rx_reg_rdata;
    err = rx_reg_err;
    @(negedge clk);
    check(!rx_reg_ack, "answer longer than one cycle");
  endtask

  function automatic bit [31:0] expected_read(int offset);
    if (!map.exists(offset)) return 32'd0;
    if (map[offset].writable) return model[offset];
    return counter_value(offset);
  endfunction

  task automatic check_read(int offset);
    bit [31:0] rdata;
    bit err;
    access(1'b0, offset[11:0], 32'd0, 4'h0, rdata, err);
    check(err == !map.exists(offset), $sformatf("read %h error %b", offset, err));
    check(rdata == expected_read(offset), $sformatf(
          "read %h: %h, expected %h", offset, rdata, expected_read(offset)));
  endtask

  task automatic check_write(int offset, bit [31:0] data, bit [3:0] strobes);
    bit [31:0] rdata;
    bit err;
    bit ok = map.exists(offset) && map[offset].writable;
    bit [31:0] mask = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
    access(1'b1, offset[11:0], data, strobes, rdata, err);
    check(err == !ok, $sformatf("write %h error %b", offset, err));
    if (ok) model[offset] = ((model[offset] & ~mask) | (data & mask)) & map[offset].mask;
  endtask

  task automatic check_outputs();
    check(cfg_cack_limit == model[12'h000][15:0] && cfg_cack_interval == model[12'h004] &&
              cfg_rst_limit == model[12'h008][15:0] && cfg_rst_interval == model[12'h00c],
          "limit outputs differ from the register model");
  endtask

  task automatic model_reset();
    foreach (map[offset]) if (map[offset].writable) model[offset] = map[offset].reset;
  endtask

  initial begin
    int offsets[$];
    build_map();
    foreach (reply_counts[i]) reply_counts[i] = $urandom;
    foreach (parser_counts[i]) parser_counts[i] = $urandom;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    model_reset();
    check_outputs();

    // reset values and the counter map, the first access on the first edge after reset
    foreach (map[offset]) offsets.push_back(offset);
    foreach (offsets[i]) check_read(offsets[i]);

    // counters follow their inputs
    repeat (20) begin
      foreach (reply_counts[i]) reply_counts[i] = $urandom;
      foreach (parser_counts[i]) parser_counts[i] = $urandom;
      foreach (offsets[i]) if (!map[offsets[i]].writable) check_read(offsets[i]);
    end

    // limits with random data and strobes, counters refuse writes
    repeat (40) begin
      automatic int offset = offsets[$urandom_range(0, offsets.size() - 1)];
      check_write(offset, $urandom, 4'($urandom));
      check_read(offset);
      check_outputs();
    end

    // undefined offsets
    for (int offset = 12'h024; offset < 12'h100; offset += 4) check_read(offset);
    for (int offset = 12'h154; offset < 'h1000; offset += 4 * $urandom_range(1, 37)) begin
      check_read(offset);
      check_write(offset, $urandom, 4'hf);
    end

    // RX_ENTRIES counts header answers, wraps at 2^16 and reads steady while answers stop
    release_percent = 60;
    repeat (30) check_read(12'h020);
    release_percent = 100;
    wait (entries_model >= 65536 + 7);
    release_percent = 0;
    repeat (2) @(negedge clk);
    check(entries_model >= 65536 + 7, "RX_ENTRIES wrap reached");
    check_read(12'h020);
    release_percent = 30;

    // reset in the middle of changed limits
    check_write(12'h000, 32'h1234, 4'hf);
    check_write(12'h00c, 32'h55, 4'hf);
    @(negedge clk);
    rst = 1'b1;
    repeat (2) @(negedge clk);
    check(!rx_reg_ack, "answer in reset");
    rst = 1'b0;
    model_reset();
    check_outputs();
    check_read(12'h000);
    check_read(12'h00c);
    release_percent = 0;
    repeat (2) @(negedge clk);
    check_read(12'h020);
    check(entries_model < 100, "RX_ENTRIES model cleared by rst");

    if (errors != 0) $fatal(1, "FAIL: %0d of %0d checks failed", errors, checks);
    $display("PASS tb_mst_rx_regs: %0d checks", checks);
    $finish;
  end

endmodule
