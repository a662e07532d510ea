// Unit test of the AXI4-Lite register front end and the global region.
`timescale 1ns / 1ps

module tb_mst_axil_regs;

  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer IRQ_W = 16;
  localparam integer REGIONS = 8;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;
  localparam [1:0] DECERR = 2'b11;

  reg clk = 1'b0;
  reg rst = 1'b1;
  reg rst_bus = 1'b1;
  integer cycle = 0;
  integer checks = 0;
  integer order_checks = 0;
  string phase = "start";

  always #1.28 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d in %s", cycle, phase);
  end

  // ---------------------------------------------------------------------------
  // AXI4-LITE MASTER SIGNALS
  // ---------------------------------------------------------------------------

  // The same master drives both instances, and target picks the one whose
  // valids are raised and whose answers are taken.
  integer               target = 0;
  reg     [       19:0] awaddr = '0;
  reg                   awvalid = 1'b0;
  reg     [       31:0] wdata = '0;
  reg     [        3:0] wstrb = '0;
  reg                   wvalid = 1'b0;
  reg                   bready = 1'b0;
  reg     [       19:0] araddr = '0;
  reg                   arvalid = 1'b0;
  reg                   rready = 1'b0;
  wire    [        1:0] awready;
  wire    [        1:0] wready;
  wire    [        1:0] bvalid;
  wire    [        1:0] bresp              [2];
  wire    [        1:0] arready;
  wire    [        1:0] rvalid;
  wire    [       31:0] rdata              [2];
  wire    [        1:0] rresp              [2];
  reg     [  IRQ_W-1:0] irq_cause = '0;
  wire    [        1:0] irq;

  // REGISTER BUS
  wire    [        1:0] reg_req;
  wire    [        1:0] reg_we;
  wire    [       19:0] reg_addr           [2];
  wire    [       31:0] reg_wdata          [2];
  wire    [        3:0] reg_wstrb          [2];
  wire    [REGIONS-1:0] reg_sel            [2];
  reg     [REGIONS-1:0] region_ack         [2];
  reg     [       31:0] region_rdata       [2];
  reg                   region_err         [2];

  // configuration outputs of the full instance
  wire                  cfg_tx_enable;
  wire                  cfg_rx_enable;
  wire    [       47:0] cfg_local_mac;
  wire    [       31:0] cfg_local_ip;
  wire    [      127:0] cfg_iss_key;
  wire    [       15:0] cfg_tick_cycles;
  wire    [       15:0] cfg_ts_prescale;
  wire    [       31:0] cfg_rto_init;
  wire    [       31:0] cfg_rto_min;
  wire    [       31:0] cfg_rto_max;
  wire    [       31:0] cfg_delack_ticks;
  wire    [       31:0] cfg_keepalive_idle;
  wire    [       31:0] cfg_msl_ticks;
  wire    [        3:0] cfg_syn_retries;
  wire    [        7:0] cfg_starve_limit;
  wire    [       11:0] cfg_order_reserve;
  wire    [       15:0] cfg_thr_tick_cycles;
  wire    [       63:0] cycle_count;

  mst_axil_regs #(
      .IRQ_W(IRQ_W)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .rst_bus           (rst_bus),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_awvalid    (awvalid && target == 0),
      .s_axil_awready    (awready[0]),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_wvalid     (wvalid && target == 0),
      .s_axil_wready     (wready[0]),
      .s_axil_bresp      (bresp[0]),
      .s_axil_bvalid     (bvalid[0]),
      .s_axil_bready     (bready && target == 0),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_arvalid    (arvalid && target == 0),
      .s_axil_arready    (arready[0]),
      .s_axil_rdata      (rdata[0]),
      .s_axil_rresp      (rresp[0]),
      .s_axil_rvalid     (rvalid[0]),
      .s_axil_rready     (rready && target == 0),
      .reg_req           (reg_req[0]),
      .reg_we            (reg_we[0]),
      .reg_addr          (reg_addr[0]),
      .reg_wdata         (reg_wdata[0]),
      .reg_wstrb         (reg_wstrb[0]),
      .reg_sel_arp       (reg_sel[0][0]),
      .reg_sel_session   (reg_sel[0][1]),
      .reg_sel_command   (reg_sel[0][2]),
      .reg_sel_template  (reg_sel[0][3]),
      .reg_sel_counter   (reg_sel[0][4]),
      .reg_sel_trace     (reg_sel[0][5]),
      .reg_sel_dma       (reg_sel[0][6]),
      .reg_sel_rx        (reg_sel[0][7]),
      .arp_reg_ack       (region_ack[0][0]),
      .arp_reg_rdata     (region_rdata[0]),
      .arp_reg_err       (region_err[0]),
      .session_reg_ack   (region_ack[0][1]),
      .session_reg_rdata (region_rdata[0]),
      .session_reg_err   (region_err[0]),
      .command_reg_ack   (region_ack[0][2]),
      .command_reg_rdata (region_rdata[0]),
      .command_reg_err   (region_err[0]),
      .template_reg_ack  (region_ack[0][3]),
      .template_reg_rdata(region_rdata[0]),
      .template_reg_err  (region_err[0]),
      .counter_reg_ack   (region_ack[0][4]),
      .counter_reg_rdata (region_rdata[0]),
      .counter_reg_err   (region_err[0]),
      .trace_reg_ack     (region_ack[0][5]),
      .trace_reg_rdata   (region_rdata[0]),
      .trace_reg_err     (region_err[0]),
      .dma_reg_ack       (region_ack[0][6]),
      .dma_reg_rdata     (region_rdata[0]),
      .dma_reg_err       (region_err[0]),
      .rx_reg_ack        (region_ack[0][7]),
      .rx_reg_rdata      (region_rdata[0]),
      .rx_reg_err        (region_err[0]),
      .cfg_tx_enable     (cfg_tx_enable),
      .cfg_rx_enable     (cfg_rx_enable),
      .cfg_local_mac     (cfg_local_mac),
      .cfg_local_ip      (cfg_local_ip),
      .cfg_iss_key       (cfg_iss_key),
      .cfg_tick_cycles   (cfg_tick_cycles),
      .cfg_ts_prescale   (cfg_ts_prescale),
      .cfg_rto_init      (cfg_rto_init),
      .cfg_rto_min       (cfg_rto_min),
      .cfg_rto_max       (cfg_rto_max),
      .cfg_delack_ticks  (cfg_delack_ticks),
      .cfg_keepalive_idle(cfg_keepalive_idle),
      .cfg_msl_ticks     (cfg_msl_ticks),
      .cfg_syn_retries   (cfg_syn_retries),
      .cfg_starve_limit  (cfg_starve_limit),
      .cfg_order_reserve (cfg_order_reserve),
      .cfg_thr_tick_cycles(cfg_thr_tick_cycles),
      .cycle_count       (cycle_count),
      .irq_cause         (irq_cause),
      .irq               (irq[0])
  );

  // A build without speculation and instrumentation, with 16 sessions.
  mst_axil_regs #(
      .SPEC_EN        (0),
      .INSTR_EN       (0),
      .N_SESSIONS     (16),
      .COUNTER_PRESENT(0),
      .TRACE_PRESENT  (0),
      .IRQ_W          (IRQ_W)
  ) u_lean (
      .clk               (clk),
      .rst               (rst),
      .rst_bus           (rst_bus),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_awvalid    (awvalid && target == 1),
      .s_axil_awready    (awready[1]),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_wvalid     (wvalid && target == 1),
      .s_axil_wready     (wready[1]),
      .s_axil_bresp      (bresp[1]),
      .s_axil_bvalid     (bvalid[1]),
      .s_axil_bready     (bready && target == 1),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_arvalid    (arvalid && target == 1),
      .s_axil_arready    (arready[1]),
      .s_axil_rdata      (rdata[1]),
      .s_axil_rresp      (rresp[1]),
      .s_axil_rvalid     (rvalid[1]),
      .s_axil_rready     (rready && target == 1),
      .reg_req           (reg_req[1]),
      .reg_we            (reg_we[1]),
      .reg_addr          (reg_addr[1]),
      .reg_wdata         (reg_wdata[1]),
      .reg_wstrb         (reg_wstrb[1]),
      .reg_sel_arp       (reg_sel[1][0]),
      .reg_sel_session   (reg_sel[1][1]),
      .reg_sel_command   (reg_sel[1][2]),
      .reg_sel_template  (reg_sel[1][3]),
      .reg_sel_counter   (reg_sel[1][4]),
      .reg_sel_trace     (reg_sel[1][5]),
      .reg_sel_dma       (reg_sel[1][6]),
      .reg_sel_rx        (reg_sel[1][7]),
      .arp_reg_ack       (region_ack[1][0]),
      .arp_reg_rdata     (region_rdata[1]),
      .arp_reg_err       (region_err[1]),
      .session_reg_ack   (region_ack[1][1]),
      .session_reg_rdata (region_rdata[1]),
      .session_reg_err   (region_err[1]),
      .command_reg_ack   (region_ack[1][2]),
      .command_reg_rdata (region_rdata[1]),
      .command_reg_err   (region_err[1]),
      .template_reg_ack  (region_ack[1][3]),
      .template_reg_rdata(region_rdata[1]),
      .template_reg_err  (region_err[1]),
      .counter_reg_ack   (region_ack[1][4]),
      .counter_reg_rdata (region_rdata[1]),
      .counter_reg_err   (region_err[1]),
      .trace_reg_ack     (region_ack[1][5]),
      .trace_reg_rdata   (region_rdata[1]),
      .trace_reg_err     (region_err[1]),
      .dma_reg_ack       (region_ack[1][6]),
      .dma_reg_rdata     (region_rdata[1]),
      .dma_reg_err       (region_err[1]),
      .rx_reg_ack        (region_ack[1][7]),
      .rx_reg_rdata      (region_rdata[1]),
      .rx_reg_err        (region_err[1]),
      .cfg_tx_enable     (),
      .cfg_rx_enable     (),
      .cfg_local_mac     (),
      .cfg_local_ip      (),
      .cfg_iss_key       (),
      .cfg_tick_cycles   (),
      .cfg_ts_prescale   (),
      .cfg_rto_init      (),
      .cfg_rto_min       (),
      .cfg_rto_max       (),
      .cfg_delack_ticks  (),
      .cfg_keepalive_idle(),
      .cfg_msl_ticks     (),
      .cfg_syn_retries   (),
      .cfg_starve_limit  (),
      .cfg_order_reserve (),
      .cfg_thr_tick_cycles(),
      .cycle_count       (),
      .irq_cause         (irq_cause),
      .irq               (irq[1])
  );

  // ---------------------------------------------------------------------------
  // REGION MODELS
  // ---------------------------------------------------------------------------

  // Each region keeps its own words, answers after 1 to 6 cycles and reports
  // an error on offset 0xffc of any 4 KiB page. The DMA region answers on the
  // edge after its request, as the DMA does.
  typedef struct {
    bit        we;
    bit [19:0] addr;
    bit [31:0] wdata;
    bit [3:0]  wstrb;
    integer    region;
  } request_t;

  bit       [31:0] region_mem          [2] [REGIONS] [bit [19:0]];
  request_t        region_log          [2] [      $];
  integer          region_wait         [2];
  request_t        region_pending      [2];
  bit              region_busy         [2];
  integer          region_max_wait = 6;
  bit              region_hold         [2] = '{0, 0};  // a held region keeps its answer back

  function automatic bit [31:0] region_default(input integer region, input bit [19:0] addr);
    return {region[3:0], 8'h5a, addr} ^ 32'h13579bdf;
  endfunction

  for (genvar inst = 0; inst < 2; inst++) begin : g_region
    always @(posedge clk) begin
      region_ack[inst]   <= '0;
      region_err[inst]   <= 1'b0;
      region_rdata[inst] <= $urandom;
      // rst returns every region to its reset values, and rst_bus leaves them
      if (rst) begin
        region_busy[inst] = 0;
        for (int r = 0; r < REGIONS; r++) region_mem[inst][r].delete();
      end else if (reg_req[inst]) begin
        request_t request;
        if (region_busy[inst]) $error("request while one is open");
        if (!$onehot(reg_sel[inst])) $error("select %b with a request", reg_sel[inst]);
        request.we = reg_we[inst];
        request.addr = reg_addr[inst];
        request.wdata = reg_wdata[inst];
        request.wstrb = reg_wstrb[inst];
        for (int r = 0; r < REGIONS; r++) if (reg_sel[inst][r]) request.region = r;
        region_log[inst].push_back(request);
        region_pending[inst] = request;
        region_busy[inst] = 1;
        region_wait[inst] = (request.region == 6) ? -1 : $urandom_range(0, region_max_wait - 1);
      end
      if (!rst && region_busy[inst] && !region_hold[inst]) begin
        if (region_wait[inst] < 0 || (!reg_req[inst] && region_wait[inst] == 0)) begin
          automatic request_t request = region_pending[inst];
          automatic bit [19:0] word = {request.addr[19:2], 2'b00};
          automatic bit [31:0] value;
          region_busy[inst] = 0;
          region_ack[inst][request.region] <= 1'b1;
          region_err[inst] <= word[11:0] == 12'hffc;
          value = region_mem[inst][request.region].exists(word) ?
              region_mem[inst][request.region][word] : region_default(request.region, word);
          if (request.we && word[11:0] != 12'hffc) begin
            for (int b = 0; b < 4; b++) if (request.wstrb[b]) value[8*b+:8] = request.wdata[8*b+:8];
            region_mem[inst][request.region][word] = value;
          end
          region_rdata[inst] <= request.we ? $urandom : value;
        end else begin
          region_wait[inst]--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GLOBAL REGION MODEL
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [31:0] value;
    bit [31:0] mask;      // implemented bits
    bit        writable;
  } global_t;

  global_t global_model[bit [11:0]];
  bit [31:0] key_model[4];
  bit mac_staged;  // a low LOCAL_MAC word waits for the high word
  bit [31:0] mac_staged_value;

  task automatic global_reset();
    global_model.delete();
    global_model[12'h000] = '{32'h4d535430, 32'hffffffff, 0};
    global_model[12'h004] = '{32'h00010000, 32'hffffffff, 0};
    global_model[12'h008] = '{32'h00003f03, 32'hffffffff, 0};
    global_model[12'h00c] = '{0, 32'h3, 1};
    global_model[12'h010] = '{0, 32'hffffffff, 1};
    global_model[12'h014] = '{0, 32'hffff, 1};
    global_model[12'h018] = '{0, 32'hffffffff, 1};
    global_model[12'h01c] = '{391, 32'hffff, 1};
    global_model[12'h020] = '{1000, 32'hffff, 1};
    global_model[12'h024] = '{1000000, 32'hffffffff, 1};
    global_model[12'h028] = '{1000000, 32'hffffffff, 1};
    global_model[12'h02c] = '{60000000, 32'hffffffff, 1};
    global_model[12'h030] = '{40000, 32'hffffffff, 1};
    global_model[12'h034] = '{7200000, 32'hffffffff, 1};
    global_model[12'h038] = '{30000, 32'hffffffff, 1};
    global_model[12'h03c] = '{5, 32'hf, 1};
    global_model[12'h040] = '{16, 32'hff, 1};
    global_model[12'h044] = '{1024, 32'hfff, 1};
    global_model[12'h04c] = '{0, 32'hffff, 1};
    global_model[12'h068] = '{391, 32'hffff, 1};
    // write-only ISS key, read as 0 and kept in key_model
    for (int k = 0; k < 4; k++) begin
      global_model[12'h058+4*k] = '{0, 32'hffffffff, 1};
      key_model[k] = 0;
    end
    mac_staged = 0;
    mac_staged_value = 0;
  endtask

  bit     [IRQ_W-1:0] irq_model = '0;
  bit     [IRQ_W-1:0] irq_cause_held = '0;
  bit     [IRQ_W-1:0] irq_clear_value = '0;
  bit                 irq_clear_armed = 0;
  bit                 irq_clear_request = 0;  // taken on the next edge, after any older response
  bit                 bvalid_before = 0;
  integer             irq_settle = 0;  // cycles left before a new mask is in the model

  // ---------------------------------------------------------------------------
  // MASTER TASKS
  // ---------------------------------------------------------------------------

  integer             backpressure = 0;  // percent of cycles with bready or rready low
  integer             bus_resets = 0;  // the master drops its access when this moves

  task automatic axil_write(input bit [19:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [1:0] resp, input integer w_delay = 0);
    integer resets_at_start = bus_resets;
    fork
      begin
        awaddr  <= addr;
        awvalid <= 1'b1;
        do @(posedge clk); while (!awready[target] && bus_resets == resets_at_start);
        awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        if (bus_resets == resets_at_start) begin
          wdata  <= data;
          wstrb  <= strb;
          wvalid <= 1'b1;
          do @(posedge clk); while (!wready[target] && bus_resets == resets_at_start);
          wvalid <= 1'b0;
        end
      end
    join
    forever begin
      bready <= $urandom_range(0, 99) >= backpressure;
      @(posedge clk);
      if (bvalid[target] && bready && !rst_bus || bus_resets != resets_at_start) break;
    end
    resp = bresp[target];
    bready <= 1'b0;
  endtask

  task automatic axil_read(input bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    integer resets_at_start = bus_resets;
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready[target] && bus_resets == resets_at_start);
    arvalid <= 1'b0;
    forever begin
      rready <= $urandom_range(0, 99) >= backpressure;
      @(posedge clk);
      if (rvalid[target] && rready && !rst_bus || bus_resets != resets_at_start) break;
    end
    data = rdata[target];
    resp = rresp[target];
    rready <= 1'b0;
  endtask

  // CHECKED ACCESSES
  function automatic bit [31:0] strobe_mask(input bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic integer region_of(input bit [19:0] addr);
    if (addr[19:12] == 8'h00) return -1;
    if (addr[19:12] == 8'h01) return 0;
    if (addr[19:12] == 8'h02) return 7;
    if (addr[19:16] == 4'h1) return 1;
    if (addr[19:17] == 3'b001) return 2;
    if (addr[19:17] == 3'b010) return 3;
    if (addr[19:16] == 4'h6) return 4;
    if (addr[19:16] == 4'h7) return 5;
    if (addr[19:16] == 4'h8) return 6;
    return -2;
  endfunction

  task automatic check_write(input bit [19:0] addr, input bit [31:0] data, input bit [3:0] strb,
                             input integer w_delay = 0);
    bit [1:0] resp;
    bit [1:0] expected_resp;
    integer region = region_of(addr);
    bit [11:0] offset = {addr[11:2], 2'b00};
    integer logged = region_log[target].size();
    integer writes = 0;
    if (region == -1 && offset == 12'h048 && target == 0) begin
      irq_clear_value   = data[IRQ_W-1:0] & strobe_mask(strb);
      irq_clear_request = 1;
    end
    if (region == -1 && offset == 12'h04c) irq_settle = 1 << 30;
    axil_write(addr, data, strb, resp, w_delay);
    if (region == -1 && offset == 12'h04c) irq_settle = 3;
    if (region == -2) begin
      expected_resp = DECERR;
    end else if (region == -1) begin
      if (offset == 12'h048) begin
        expected_resp = OKAY;
      end else if (!global_model.exists(offset) || !global_model[offset].writable) begin
        expected_resp = SLVERR;
      end else if (offset >= 12'h058 && offset <= 12'h064) begin
        expected_resp = OKAY;
        key_model[(offset-12'h058)/4] = (key_model[(offset-12'h058)/4] & ~strobe_mask(strb)) |
            (data & strobe_mask(strb));
      end else if (offset == 12'h010) begin
        expected_resp = OKAY;
        mac_staged_value = ((mac_staged ? mac_staged_value : global_model[offset].value) &
                            ~strobe_mask(strb)) | (data & strobe_mask(strb));
        mac_staged = 1;
      end else if (offset == 12'h068) begin
        // THR_TICK_CYCLES: the merged field must be 64 or more, else nothing changes
        automatic bit [31:0] merged = (global_model[offset].value & ~strobe_mask(strb)) |
            (data & strobe_mask(strb));
        expected_resp = merged[15:0] < 64 ? SLVERR : OKAY;
        if (expected_resp == OKAY) global_model[offset].value = merged & global_model[offset].mask;
      end else begin
        if (offset == 12'h014 && mac_staged) begin
          global_model[12'h010].value = mac_staged_value;
          mac_staged = 0;
        end
        expected_resp = OKAY;
        global_model[offset].value = ((global_model[offset].value & ~strobe_mask(strb)) |
                                      (data & strobe_mask(strb))) & global_model[offset].mask;
      end
    end else if (target == 1 && (region == 4 || region == 5)) begin
      expected_resp = OKAY;
    end else begin
      request_t request;
      expected_resp = addr[11:2] == 10'h3ff ? SLVERR : OKAY;
      for (int i = logged; i < region_log[target].size(); i++) begin
        if (region_log[target][i].we) begin
          writes++;
          request = region_log[target][i];
        end
      end
      if (writes != 1) begin
        $error("write to %h made %0d requests", addr, writes);
      end else begin
        if (!request.we || request.addr != addr || request.wdata != data || request.wstrb != strb
            || request.region != region)
          $error("write to %h reached region %0d as %p", addr, region, request);
      end
    end
    if (target == 1 && (region == 4 || region == 5) && region_log[1].size() != logged)
      $error("stub region forwarded a request");
    if (resp !== expected_resp)
      $error("write %h: resp %0d, expected %0d", addr, resp, expected_resp);
    checks++;
  endtask

  task automatic check_read(input bit [19:0] addr);
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [31:0] expected_data = 0;
    bit [ 1:0] expected_resp = OKAY;
    integer    region = region_of(addr);
    bit [11:0] offset = {addr[11:2], 2'b00};
    bit [19:0] word = {addr[19:2], 2'b00};
    axil_read(addr, data, resp);
    if (region == -2) begin
      expected_resp = DECERR;
    end else if (region == -1) begin
      if (offset == 12'h048) expected_data = irq_model;
      else if (offset == 12'h050 || offset == 12'h054) expected_data = data;  // checked elsewhere
      else if (global_model.exists(offset)) expected_data = global_model[offset].value;
      else expected_resp = SLVERR;
      if (target == 1 && offset == 12'h008) expected_data = 32'h00000f00;
    end else if (target == 1 && (region == 4 || region == 5)) begin
      expected_data = 0;
    end else if (word[11:0] == 12'hffc) begin
      expected_resp = SLVERR;
      expected_data = data;
    end else begin
      expected_data = region_mem[target][region].exists(word) ? region_mem[target][region][word] :
          region_default(region, word);
    end
    if (resp !== expected_resp || data !== expected_data)
      $error(
          "read %h in %s: %h resp %0d, expected %h resp %0d",
          addr,
          phase,
          data,
          resp,
          expected_data,
          expected_resp
      );
    checks++;
  endtask

  task automatic check_config();
    if (cfg_tx_enable !== global_model[12'h00c].value[0] || cfg_rx_enable !== global_model[12'h00c].value[1]
        || cfg_local_mac !== {global_model[12'h014].value[15:0], global_model[12'h010].value}
        || cfg_local_ip !== global_model[12'h018].value
        || cfg_iss_key !== {key_model[3], key_model[2], key_model[1], key_model[0]}
        || cfg_tick_cycles !== global_model[12'h01c].value[15:0]
        || cfg_ts_prescale !== global_model[12'h020].value[15:0]
        || cfg_rto_init !== global_model[12'h024].value || cfg_rto_min !== global_model[12'h028].value
        || cfg_rto_max !== global_model[12'h02c].value
        || cfg_delack_ticks !== global_model[12'h030].value
        || cfg_keepalive_idle !== global_model[12'h034].value
        || cfg_msl_ticks !== global_model[12'h038].value
        || cfg_syn_retries !== global_model[12'h03c].value[3:0]
        || cfg_starve_limit !== global_model[12'h040].value[7:0]
        || cfg_order_reserve !== global_model[12'h044].value[11:0]
        || cfg_thr_tick_cycles !== global_model[12'h068].value[15:0])
      $error("configuration outputs differ from the register model");
    checks++;
  endtask

  function automatic bit [19:0] random_address();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return {8'h00, 4'h0, 6'($urandom_range(0, 27)), 2'($urandom)};
      3: return {8'h01, 12'($urandom)};
      4: return 20'h10000 | 20'($urandom) & 20'h0ffff;
      5: return 20'h20000 | 20'($urandom) & 20'h1ffff;
      6: return 20'h40000 | 20'($urandom) & 20'h1ffff;
      7: return {4'($urandom_range(6, 8)), 16'($urandom)};
      8: return {4'($urandom_range(9, 15)), 16'($urandom)};
      default:
      return {8'($urandom_range(
          2, 15
      )), 12'($urandom)} | ($urandom_range(
          0, 3
      ) == 0 ? 20'hffc : 20'h0);
    endcase
  endfunction

  task automatic random_access();
    bit [19:0] addr = random_address();
    if ($urandom_range(0, 1)) check_write(addr, $urandom, 4'($urandom), $urandom_range(0, 2));
    else check_read(addr);
  endtask

  // The master keeps its access across rst, which the port answers.
  task automatic do_reset(input integer cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
    global_reset();
    irq_model = '0;
  endtask

  // rst_bus resets the master with the port, so the access in flight is dropped.
  task automatic do_bus_reset(input integer cycles, input bit with_rst = 0);
    bus_resets++;
    rst_bus <= 1'b1;
    if (with_rst) rst <= 1'b1;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_bus <= 1'b0;
    if (with_rst) begin
      rst <= 1'b0;
      global_reset();
      irq_model = '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // INTERRUPT MODEL
  // ---------------------------------------------------------------------------

  // The model runs one edge behind the design, because a write-one-to-clear
  // is seen only when its response rises on the edge after the clear.

  always @(posedge clk) begin
    if (rst) begin
      irq_model = '0;
      irq_cause_held = '0;
      irq_clear_armed = 0;
      irq_clear_request = 0;
      bvalid_before = 0;
    end else begin
      automatic bit clear_edge = irq_clear_armed && bvalid[0] && !bvalid_before;
      automatic
      bit [IRQ_W-1:0]
      status_next = (irq_model & ~(clear_edge ? irq_clear_value : '0)) | irq_cause_held;
      if (irq_settle > 0) irq_settle--;
      else if (irq[0] !== |(irq_model & global_model[12'h04c].value[IRQ_W-1:0]))
        $error(
            "irq %b against status %h in %s (design %h mask %h model mask %h)",
            irq[0],
            irq_model,
            phase,
            u_dut.irq_status_reg,
            u_dut.irq_mask_reg,
            global_model[12'h04c].value
        );
      if (clear_edge) irq_clear_armed = 0;
      if (irq_clear_request) begin
        irq_clear_armed   = 1;
        irq_clear_request = 0;
      end
      irq_model = status_next;
      irq_cause_held = irq_cause;
      bvalid_before = bvalid[0];
    end
  end

  // LOCAL_MAC CHANGES
  // The MAC changes only on the edge on which the response of a high-word write rises, and
  // to 0 on a rst edge, which the monitor sees one edge later.
  bit [47:0] mac_before = '0;
  bit mac_rst_before = 1;
  bit mac_bvalid_before = 0;
  bit [19:0] aw_taken = '0;  // address of the last write address handshake
  integer mac_commits = 0;

  always @(posedge clk) begin
    if (!rst && !(mac_rst_before && cfg_local_mac == 48'd0) && cfg_local_mac !== mac_before) begin
      checks++;
      mac_commits++;
      if (!(bvalid[0] && !mac_bvalid_before && aw_taken[19:12] == 8'h00 &&
            aw_taken[11:2] == 10'h005))
        $error("LOCAL_MAC changed to %h away from the response of a high-word write (%s)",
               cfg_local_mac, phase);
    end
    mac_before = cfg_local_mac;
    mac_bvalid_before = bvalid[0];
    mac_rst_before = rst;
    if (awvalid && awready[0]) aw_taken = awaddr;
  end

  // THR_TICK_CYCLES CHANGES
  // The throttle tick takes a written value on the edge on which the response of its write
  // rises, and its reset value on a rst edge.
  bit [15:0] tick_before = 16'd391;
  bit tick_rst_before = 1;
  bit tick_bvalid_before = 0;
  integer tick_commits = 0;

  always @(posedge clk) begin
    if (!rst && !(tick_rst_before && cfg_thr_tick_cycles == 16'd391) &&
        cfg_thr_tick_cycles !== tick_before) begin
      checks++;
      tick_commits++;
      if (!(bvalid[0] && !tick_bvalid_before && aw_taken[19:12] == 8'h00 &&
            aw_taken[11:2] == 10'h01a))
        $error("THR_TICK_CYCLES changed to %0d away from the response of its write (%s)",
               cfg_thr_tick_cycles, phase);
      if (cfg_thr_tick_cycles < 16'd64)
        $error("THR_TICK_CYCLES holds %0d, below the minimum of 64", cfg_thr_tick_cycles);
    end
    tick_before = cfg_thr_tick_cycles;
    tick_bvalid_before = bvalid[0];
    tick_rst_before = rst;
  end

  // ---------------------------------------------------------------------------
  // PORT MONITOR
  // ---------------------------------------------------------------------------

  // Edges are numbered by cycle as read on the edge. A response became valid on edge v when its
  // valid is first seen on edge v+1.
  integer aw_edges[$];  // edges on which each kind of part was taken
  integer w_edges[$];
  integer ar_edges[$];
  integer b_edges[$];  // edge on which each write response became valid
  bit [1:0] b_resps[$];
  integer r_edges[$];
  bit [1:0] r_resps[$];
  bit [31:0] r_datas[$];
  integer b_taken = -1;  // last edge on which the host took each kind of response
  integer r_taken = -1;
  integer region_answer_edge = -1;  // last edge on which region model 0 raised its answer
  integer request_edges[$];  // edges on which the port raised a request to region model 0
  integer answer_edges[$];  // edges on which region model 0 raised an answer
  integer r_taken_bus_reset = -1;  // last edge of rst_bus on which the host took a read response
  bit b_shown = 0;
  bit r_shown = 0;

  always @(posedge clk) begin
    if (target == 0) begin
      if (awvalid && awready[0]) aw_edges.push_back(cycle);
      if (wvalid && wready[0]) w_edges.push_back(cycle);
      if (arvalid && arready[0]) ar_edges.push_back(cycle);
      if (bvalid[0] && !b_shown) begin
        b_edges.push_back(cycle - 1);
        b_resps.push_back(bresp[0]);
      end
      if (rvalid[0] && !r_shown) begin
        r_edges.push_back(cycle - 1);
        r_resps.push_back(rresp[0]);
        r_datas.push_back(rdata[0]);
      end
      if (bvalid[0] && bready && !rst_bus) b_taken = cycle;
      if (rvalid[0] && rready && !rst_bus) r_taken = cycle;
      b_shown = bvalid[0] && !bready && !rst_bus;
      r_shown = rvalid[0] && !rready && !rst_bus;
      if (rvalid[0] && rready && rst_bus) r_taken_bus_reset = cycle;
      if (|region_ack[0]) region_answer_edge = cycle - 1;
      if (reg_req[0]) request_edges.push_back(cycle - 1);
      if (|region_ack[0]) answer_edges.push_back(cycle - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // RESET CASES
  // ---------------------------------------------------------------------------

  localparam integer PH_ADDR = 0;  // the address alone taken
  localparam integer PH_DATA = 1;  // the write data alone taken
  localparam integer PH_TAKEN = 2;  // every part taken, not started
  localparam integer PH_SERVICE = 3;  // started, with the global answer due or a region holding it
  localparam integer PH_RESPONSE = 4;  // response valid, ready low
  localparam bit [19:0] LOCAL_IP = 20'h00018;

  integer reset_cases = 0;

  integer now_edge = 0;  // the edge just passed, kept by step and to_edge

  task automatic step();
    @(posedge clk);
    now_edge = cycle;
  endtask

  // Returns right after edge n, or at once when it has passed.
  task automatic to_edge(input integer n);
    while (now_edge < n) step();
  endtask

  function automatic bit [31:0] region_value(input bit [19:0] addr);
    bit [19:0] word = {addr[19:2], 2'b00};
    integer region = region_of(addr);
    return region_mem[0][region].exists(word) ? region_mem[0][region][word] :
        region_default(region, word);
  endfunction

  // Expected edge of the response of an access met by rst: the port is idle, so the access
  // starts on the edge after its last part, or has started before R and is answered on R.
  function automatic integer met_response_edge(input integer last_part, input integer first_reset);
    integer start = last_part + 1;
    return start < first_reset ? first_reset : start + 1;
  endfunction

  task automatic expect_response(input string name, input bit is_write, input integer first,
                                 input integer edge_expected, input bit [1:0] resp_expected,
                                 input bit [31:0] data_expected);
    integer edges = is_write ? b_edges.size() : r_edges.size();
    integer edge_seen = is_write ? b_edges[first] : r_edges[first];
    bit [1:0] resp_seen = is_write ? b_resps[first] : r_resps[first];
    if (edges != first + 1) begin
      $error("%s: %0d responses, expected one", name, edges - first);
    end else if (edge_seen != edge_expected || resp_seen !== resp_expected ||
                 (!is_write && r_datas[first] !== data_expected)) begin
      $error("%s: response on edge %0d resp %0d data %h, expected edge %0d resp %0d data %h",
             name, edge_seen, resp_seen, is_write ? 32'd0 : r_datas[first], edge_expected,
             resp_expected, data_expected);
    end
    checks++;
  endtask

  // One access to LOCAL_IP or a region, met by rst (or ended by rst_bus) in the given phase,
  // then an access of the other kind offered in reset and taken on the first edge after it.
  task automatic reset_case(input string name, input bit use_bus, input bit is_write,
                            input integer phase_kind, input bit [19:0] addr,
                            input integer length, input bit ready_in_reset = 0);
    integer t, r, f, v;
    integer first_b, first_r, logged;
    integer last_part, fresh_first, fresh_start;
    bit [31:0] value = $urandom;
    bit [31:0] read_expected;
    bit in_global = region_of(addr) == -1;
    bit in_dma = region_of(addr) == 6;
    bit started;
    bit requested;  // the region took the request before the reset
    bit fresh;
    integer aw_expected[$];
    integer w_expected[$];
    integer ar_expected[$];

    phase = name;
    reset_cases++;
    target = 0;
    step();
    aw_edges.delete();
    w_edges.delete();
    ar_edges.delete();
    first_b = b_edges.size();
    first_r = r_edges.size();
    logged = region_log[0].size();
    read_expected = in_global ? global_model[LOCAL_IP[11:0]].value : region_value(addr);
    region_hold[0] = phase_kind == PH_SERVICE && !in_global && !in_dma;

    // the first parts, all taken on edge t
    awaddr <= addr;
    araddr <= addr;
    wdata <= value;
    wstrb <= 4'hf;
    if (is_write) begin
      awvalid <= phase_kind != PH_DATA;
      wvalid  <= phase_kind != PH_ADDR;
    end else begin
      arvalid <= 1'b1;
    end
    step();
    t = now_edge;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;

    // r is the first edge with the reset high
    if (phase_kind == PH_RESPONSE) begin
      while (is_write ? b_edges.size() == first_b : r_edges.size() == first_r) step();
      v = is_write ? b_edges[first_b] : r_edges[first_r];
      if (is_write && in_global) global_model[LOCAL_IP[11:0]].value = value;
      r = v + 3;
    end else if (phase_kind == PH_SERVICE) begin
      r = in_global || in_dma ? t + 2 : t + 4;
    end else begin
      r = t + 1;
    end
    started = phase_kind == PH_SERVICE || phase_kind == PH_RESPONSE;
    requested = started && !(in_dma && phase_kind == PH_SERVICE && !use_bus);
    to_edge(r - 1);
    if (use_bus) begin
      bus_resets++;
      rst_bus <= 1'b1;
    end else begin
      rst <= 1'b1;
    end

    // The master keeps offering the missing part of a write across rst, and is reset by rst_bus.
    if (!use_bus && is_write && phase_kind == PH_ADDR) wvalid <= 1'b1;
    if (!use_bus && is_write && phase_kind == PH_DATA) awvalid <= 1'b1;
    if (!use_bus) begin
      bready <= !is_write || phase_kind != PH_RESPONSE || ready_in_reset;
      rready <= is_write || phase_kind != PH_RESPONSE || ready_in_reset;
    end

    // an access of the other kind, offered in reset, where the met access leaves its channel free
    to_edge(r + length - 2);
    fresh = use_bus || !is_write || phase_kind > PH_DATA;
    if (fresh) begin
      if (is_write || use_bus) begin
        araddr  <= LOCAL_IP;
        arvalid <= 1'b1;
      end else begin
        awaddr  <= LOCAL_IP;
        wdata   <= value ^ 32'h5a5a_0000;
        wstrb   <= 4'hf;
        awvalid <= 1'b1;
        wvalid  <= 1'b1;
      end
    end
    to_edge(r + length - 1);
    if (use_bus) rst_bus <= 1'b0;
    else rst <= 1'b0;
    f = r + length;
    if (!use_bus) begin
      global_reset();
      irq_model = '0;
    end else if (is_write && in_global && started) begin
      global_model[LOCAL_IP[11:0]].value = value;
    end
    step();
    if (now_edge != f) $error("%s: reset fell at edge %0d, expected %0d", name, now_edge, f);
    wvalid  <= 1'b0;
    awvalid <= 1'b0;
    arvalid <= 1'b0;
    if (phase_kind == PH_RESPONSE && !ready_in_reset) begin
      repeat ($urandom_range(0, 3)) step();
      bready <= 1'b1;
      rready <= 1'b1;
    end
    // A region that still holds an ended access answers later, and the port waits for it. rst
    // reset the region instead.
    if (use_bus) begin
      repeat (3) step();
      bready <= 1'b1;
      rready <= 1'b1;
    end
    region_hold[0] = 0;

    // the response of the met access, or none after rst_bus
    to_edge(f + 30);
    bready <= 1'b0;
    rready <= 1'b0;
    last_part = (is_write && phase_kind <= PH_DATA) ? f : t;

    // The parts: the first on edge t, a missing write part on edge f after rst, and the access
    // of the other kind on edge f.
    aw_expected = {};
    w_expected = {};
    ar_expected = {};
    if (is_write) begin
      if (phase_kind != PH_DATA) aw_expected.push_back(t);
      else if (!use_bus) aw_expected.push_back(f);
      if (phase_kind != PH_ADDR) w_expected.push_back(t);
      else if (!use_bus) w_expected.push_back(f);
    end else begin
      ar_expected.push_back(t);
    end
    if (fresh && (is_write || use_bus)) ar_expected.push_back(f);
    if (fresh && !(is_write || use_bus)) begin
      aw_expected.push_back(f);
      w_expected.push_back(f);
    end
    if (aw_edges != aw_expected || w_edges != w_expected || ar_edges != ar_expected)
      $error("%s: parts taken on AW %p W %p AR %p, expected %p %p %p", name, aw_edges, w_edges,
             ar_edges, aw_expected, w_expected, ar_expected);
    checks++;
    if (use_bus) begin
      integer responses = is_write ? b_edges.size() - first_b : r_edges.size() - first_r - 1;
      if (responses != (phase_kind == PH_RESPONSE))
        $error("%s: %0d responses to an access that rst_bus ended", name, responses);
      checks++;
    end else if (phase_kind == PH_RESPONSE) begin
      expect_response(name, is_write, is_write ? first_b : first_r, v,
                      in_global || addr[11:2] != 10'h3ff ? OKAY : SLVERR, read_expected);
      if ((is_write ? b_taken : r_taken) < r)
        $error("%s: the response was taken before the reset", name);
    end else begin
      expect_response(name, is_write, is_write ? first_b : first_r,
                      met_response_edge(last_part, r), SLVERR, 32'd0);
    end

    // A met or unstarted access reaches no region. A started one reached it, or the DMA samples it
    // on the first edge of the reset, which rst_bus leaves to answer and rst drops.
    if (!in_global && region_log[0].size() != logged + requested)
      $error("%s: %0d region requests, expected %0d", name, region_log[0].size() - logged,
             requested);

    // the access of the other kind, taken on the first edge after the reset, served as usual
    if (fresh) begin
      if (is_write || use_bus) begin
        fresh_first = r_edges.size() - 1;
        fresh_start = f + 1;
        if (!use_bus && b_taken >= fresh_start) fresh_start = b_taken + 1;
        if (use_bus && phase_kind == PH_SERVICE && !in_global &&
            region_answer_edge + 2 > fresh_start)
          fresh_start = region_answer_edge + 2;
        expect_response({name, ", read after the reset"}, 1'b0, fresh_first, fresh_start + 1, OKAY,
                        global_model[LOCAL_IP[11:0]].value);
      end else begin
        fresh_first = b_edges.size() - 1;
        fresh_start = f + 1;
        if (r_taken >= fresh_start) fresh_start = r_taken + 1;
        expect_response({name, ", write after the reset"}, 1'b1, fresh_first, fresh_start + 1,
                        OKAY, 32'd0);
        global_model[LOCAL_IP[11:0]].value = value ^ 32'h5a5a_0000;
      end
    end

    // the write was made only where the rule says so
    check_read(LOCAL_IP);
    if (!in_global) check_read(addr);
    check_config();
  endtask

  // A read and a write open together when the reset rises. With behind set, the first kind's
  // response waits with its ready low while the other kind is taken behind it. Otherwise both
  // are taken on one edge after a read, so the write goes first. After a write, rst_bus ends
  // both, and a pair taken on the first edge after it starts with the write.
  task automatic reset_pair_case(input string name, input bit use_bus, input bit first_write,
                                 input bit behind, input integer length);
    integer t, r, f, response_taken;
    integer first_b, first_r;
    integer write_edge, read_edge;
    bit [31:0] value = $urandom;
    bit [31:0] ip_before;

    phase = name;
    reset_cases++;
    target = 0;
    if (!behind) first_write = 1'b1;
    if (!behind && use_bus) check_write(LOCAL_IP, $urandom, 4'hf);
    else check_read(LOCAL_IP);
    ip_before = global_model[LOCAL_IP[11:0]].value;
    step();
    first_b = b_edges.size();
    first_r = r_edges.size();
    awaddr <= LOCAL_IP;
    wdata  <= value;
    wstrb  <= 4'hf;
    araddr <= LOCAL_IP;
    bready <= 1'b0;
    rready <= 1'b0;
    if (first_write || !behind) begin
      awvalid <= 1'b1;
      wvalid  <= 1'b1;
    end
    if (!first_write || !behind) arvalid <= 1'b1;
    step();
    t = now_edge;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    if (behind) begin
      // the other kind is taken on t+1 and waits behind the response that is valid on t+2
      if (first_write) arvalid <= 1'b1;
      else begin
        awvalid <= 1'b1;
        wvalid  <= 1'b1;
      end
      step();
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      r = t + 4;
    end else begin
      r = t + 1;
    end
    to_edge(r - 1);
    if (use_bus) begin
      bus_resets++;
      rst_bus <= 1'b1;
    end else begin
      rst <= 1'b1;
    end
    to_edge(r + length - 1);
    if (use_bus) rst_bus <= 1'b0;
    else rst <= 1'b0;
    f = r + length;
    if (!use_bus) begin
      global_reset();
      irq_model = '0;
    end else if (behind && first_write) begin
      global_model[LOCAL_IP[11:0]].value = value;
    end else if (!behind) begin
      awvalid <= 1'b1;
      wvalid  <= 1'b1;
      arvalid <= 1'b1;
      step();
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
    end
    to_edge(f + $urandom_range(0, 2));
    response_taken = now_edge + 1;
    bready <= 1'b1;
    rready <= 1'b1;
    to_edge(f + 20);
    bready <= 1'b0;
    rready <= 1'b0;

    if (use_bus && !behind) begin
      // the pair after rst_bus: the write first, then the read of its value
      global_model[LOCAL_IP[11:0]].value = value;
      expect_response({name, ", write after rst_bus"}, 1'b1, first_b, f + 2, OKAY, 32'd0);
      expect_response({name, ", read after rst_bus"}, 1'b0, first_r,
                      (b_taken > f + 2 ? b_taken : f + 2) + 2, OKAY, value);
    end else if (use_bus) begin
      if (b_edges.size() != first_b + (behind && first_write) ||
          r_edges.size() != first_r + (behind && !first_write))
        $error("%s: %0d write and %0d read responses, expected only the one valid before rst_bus",
               name, b_edges.size() - first_b, r_edges.size() - first_r);
      checks++;
    end else if (behind) begin
      // the first response is kept, and the access behind it was met by rst
      write_edge = first_write ? t + 2 : response_taken + 2;
      read_edge  = first_write ? response_taken + 2 : t + 2;
      expect_response({name, ", write"}, 1'b1, first_b, write_edge, first_write ? OKAY : SLVERR,
                      32'd0);
      expect_response({name, ", read"}, 1'b0, first_r, read_edge, first_write ? SLVERR : OKAY,
                      first_write ? 32'd0 : ip_before);
    end else begin
      // the write starts on R and the read on the edge after the write's response is taken
      expect_response({name, ", write"}, 1'b1, first_b, r + 1, SLVERR, 32'd0);
      expect_response({name, ", read"}, 1'b0, first_r, (b_taken > r + 1 ? b_taken : r + 1) + 2,
                      SLVERR, 32'd0);
    end
    check_read(LOCAL_IP);
    check_config();
  endtask

  // A write to the session region that the region holds until region_hold[0] clears, with the
  // response and request counts before it and the edge that takes both its parts
  task automatic start_held_write(output integer first_b, output integer first_r,
                                  output integer logged, output integer t);
    first_b = b_edges.size();
    first_r = r_edges.size();
    logged = region_log[0].size();
    region_hold[0] = 1;
    awaddr  <= 20'h20100;
    wdata   <= $urandom;
    wstrb   <= 4'hf;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    step();
    t = now_edge;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
  endtask

  // rst_bus ends a write that a region holds, and rst comes while the port waits for the region's
  // answer. rst resets the region and ends the wait.
  task automatic drain_reset_case(input integer bus_length, input integer length);
    integer t, x, r, f;
    integer first_b, first_r, logged;

    phase = "rst while the port waits for a region after rst_bus";
    reset_cases++;
    target = 0;
    step();
    start_held_write(first_b, first_r, logged, t);
    x = t + 4;
    to_edge(x - 1);
    bus_resets++;
    rst_bus <= 1'b1;
    to_edge(x + bus_length - 1);
    rst_bus <= 1'b0;
    r = x + bus_length + 2;
    to_edge(r - 1);
    rst <= 1'b1;
    araddr  <= LOCAL_IP;
    arvalid <= 1'b1;
    rready  <= 1'b1;
    to_edge(r + length - 1);
    rst <= 1'b0;
    f = r + length;
    global_reset();
    irq_model = '0;
    step();
    arvalid <= 1'b0;
    region_hold[0] = 0;
    to_edge(f + 10);
    rready <= 1'b0;

    if (b_edges.size() != first_b) $error("%s: the ended write was answered", phase);
    if (region_log[0].size() != logged + 1)
      $error("%s: %0d region requests, expected 1", phase, region_log[0].size() - logged);
    expect_response(phase, 1'b0, first_r, f + 2, OKAY, 32'd0);
    check_read(20'h20100);
    check_config();
  endtask

  // An active open waits for its hash while rst_bus is pulsed twice, and a credit return is taken
  // after the second pulse. The port must wait for the open's answer through both pulses, so the
  // credit return reaches the region only after it and gets its own answer.
  task automatic bus_reset_twice_case();
    integer t, s, first_b, first_request, first_answer, logged;
    integer open_answer, credit_start, credit_answer;
    integer aw_expected[$];
    bit [31:0] open_word = 32'h0000_0301;
    bit [31:0] credit_word = 32'h0000_0305;

    phase = "two rst_bus pulses while an open waits for its hash";
    reset_cases++;
    target = 0;
    step();
    aw_edges.delete();
    w_edges.delete();
    ar_edges.delete();
    first_b = b_edges.size();
    first_request = request_edges.size();
    first_answer = answer_edges.size();
    logged = region_log[0].size();
    region_hold[0] = 1;
    awaddr  <= 20'h20000;
    wdata   <= open_word;
    wstrb   <= 4'hf;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    step();
    t = now_edge;
    s = t + 1;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;

    // rst_bus high on s+2 and s+5
    to_edge(s + 1);
    bus_resets++;
    rst_bus <= 1'b1;
    to_edge(s + 2);
    rst_bus <= 1'b0;
    to_edge(s + 4);
    bus_resets++;
    rst_bus <= 1'b1;
    to_edge(s + 5);
    rst_bus <= 1'b0;

    // the credit return, both parts taken on s+6
    wdata   <= credit_word;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    step();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;

    // the hash ends near s+20
    to_edge(s + 17);
    region_hold[0] = 0;
    to_edge(s + 60);
    bready <= 1'b0;

    aw_expected = {t, s + 6};
    if (aw_edges != aw_expected || w_edges != aw_expected)
      $error("%s: parts taken on AW %p W %p, expected %p", phase, aw_edges, w_edges, aw_expected);
    checks++;
    if (region_log[0].size() != logged + 2 || request_edges.size() != first_request + 2 ||
        answer_edges.size() != first_answer + 2) begin
      $error("%s: %0d region requests on %p and %0d answers, expected 2 each", phase,
             region_log[0].size() - logged, request_edges[first_request:$],
             answer_edges.size() - first_answer);
    end else begin
      open_answer = answer_edges[first_answer];
      credit_start = request_edges[first_request+1];
      credit_answer = answer_edges[first_answer+1];
      if (request_edges[first_request] != s || open_answer < s + 17)
        $error("%s: open started on %0d and answered on %0d, expected %0d and %0d or later",
               phase, request_edges[first_request], open_answer, s, s + 17);
      if (credit_start != open_answer + 2)
        $error("%s: credit return started on %0d, expected %0d, after the open's answer", phase,
               credit_start, open_answer + 2);
      if (region_log[0][logged+1].wdata !== credit_word)
        $error("%s: second request carries %h", phase, region_log[0][logged+1].wdata);
      expect_response(phase, 1'b1, first_b, credit_answer + 1, OKAY, 32'd0);
    end
    checks++;
    check_config();
  endtask

  // rst_bus ends a write that a region holds, a read is taken behind it while the port waits,
  // and rst on one edge ends the wait. The read is met by that rst, so it starts on the edge
  // after and is refused on the next.
  task automatic wait_ended_by_rst_case();
    integer t, x, r, first_b, first_r, logged;
    integer ar_expected[$];

    phase = "rst ends the wait for a region with a read taken behind it";
    reset_cases++;
    target = 0;
    step();
    ar_edges.delete();
    start_held_write(first_b, first_r, logged, t);
    x = t + 3;
    to_edge(x - 1);
    bus_resets++;
    rst_bus <= 1'b1;
    to_edge(x);
    rst_bus <= 1'b0;
    araddr  <= LOCAL_IP;
    arvalid <= 1'b1;
    rready  <= 1'b1;
    step();
    arvalid <= 1'b0;
    r = x + 3;
    to_edge(r - 1);
    rst <= 1'b1;
    to_edge(r);
    rst <= 1'b0;
    global_reset();
    irq_model = '0;
    region_hold[0] = 0;
    to_edge(r + 12);
    rready <= 1'b0;

    ar_expected = {x + 1};
    if (ar_edges != ar_expected)
      $error("%s: read taken on %p, expected %p", phase, ar_edges, ar_expected);
    if (b_edges.size() != first_b) $error("%s: the ended write was answered", phase);
    if (region_log[0].size() != logged + 1)
      $error("%s: %0d region requests, expected 1", phase, region_log[0].size() - logged);
    expect_response(phase, 1'b0, first_r, r + 2, SLVERR, 32'd0);
    check_read(20'h20100);
    check_config();
  endtask

  // A global read whose response is valid with its ready high on the first edge of rst_bus is
  // taken there, with its data.
  task automatic taken_on_bus_reset_case();
    integer t, first_r;
    bit [31:0] expected = global_model[LOCAL_IP[11:0]].value;

    phase = "a read response taken on the first edge of rst_bus";
    reset_cases++;
    target = 0;
    step();
    first_r = r_edges.size();
    araddr  <= LOCAL_IP;
    arvalid <= 1'b1;
    rready  <= 1'b1;
    step();
    t = now_edge;
    arvalid <= 1'b0;

    // started on t+1, valid on t+2, taken on t+3 with rst_bus high
    to_edge(t + 2);
    bus_resets++;
    rst_bus <= 1'b1;
    to_edge(t + 3);
    rst_bus <= 1'b0;
    rready  <= 1'b0;
    to_edge(t + 8);

    expect_response(phase, 1'b0, first_r, t + 2, OKAY, expected);
    if (r_taken_bus_reset != t + 3)
      $error("%s: taken on edge %0d of rst_bus, expected %0d", phase, r_taken_bus_reset, t + 3);
    if (rvalid[0]) $error("%s: the response is still valid after rst_bus", phase);
    checks++;
    check_config();
  endtask

  // every phase of a read and of a write, with rst and with rst_bus
  task automatic reset_phases(input bit use_bus, input bit [19:0] addr);
    string reset_name = use_bus ? "rst_bus" : "rst";
    string where = region_of(addr) == -1 ? "LOCAL_IP" : $sformatf("region address %h", addr);
    integer length = $urandom_range(1, 4);
    reset_case({reset_name, " on a write with its address alone taken, ", where}, use_bus, 1'b1,
               PH_ADDR, addr, length);
    reset_case({reset_name, " on a write with its data alone taken, ", where}, use_bus, 1'b1,
               PH_DATA, addr, length);
    reset_case({reset_name, " on a write with both parts taken, ", where}, use_bus, 1'b1, PH_TAKEN,
               addr, length);
    reset_case({reset_name, " on a write in service, ", where}, use_bus, 1'b1, PH_SERVICE, addr,
               length);
    reset_case({reset_name, " on a write response waiting, ready in reset, ", where}, use_bus, 1'b1,
               PH_RESPONSE, addr, length, 1'b1);
    reset_case({reset_name, " on a write response waiting, ready after reset, ", where}, use_bus,
               1'b1, PH_RESPONSE, addr, length, 1'b0);
    reset_case({reset_name, " on a read with its address taken, ", where}, use_bus, 1'b0, PH_TAKEN,
               addr, length);
    reset_case({reset_name, " on a read in service, ", where}, use_bus, 1'b0, PH_SERVICE, addr,
               length);
    reset_case({reset_name, " on a read response waiting, ready in reset, ", where}, use_bus, 1'b0,
               PH_RESPONSE, addr, length, 1'b1);
    reset_case({reset_name, " on a read response waiting, ready after reset, ", where}, use_bus,
               1'b0, PH_RESPONSE, addr, length, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------

  bit [19:0] region_base[8] = '{
      20'h01000,
      20'h10000,
      20'h20000,
      20'h40000,
      20'h60000,
      20'h70000,
      20'h80000,
      20'h02000
  };

  initial begin
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [63:0] first_time;
    bit [63:0] second_time;

    global_reset();

    // an access presented in reset is taken on the first edge after it
    repeat (2) @(posedge clk);
    fork
      check_write(20'h00018, 32'hc0a80101, 4'hf);
      begin
        @(posedge clk);
        if (awready[0] || wready[0] || arready[0]) $error("ready in reset");
        rst <= 1'b0;
        rst_bus <= 1'b0;
      end
    join
    check_config();

    // reset values
    phase = "reset values";
    for (int offset = 0; offset < 12'h06c; offset += 4) check_read(offset);
    check_config();

    // every register with random data and strobes
    phase = "every register with random data and strobes";
    repeat (20) begin
      for (int offset = 0; offset < 12'h06c; offset += 4) begin
        check_write(offset, $urandom, 4'($urandom), $urandom_range(0, 3));
        check_read(offset);
      end
      check_config();
    end

    // undefined offsets and unmapped space
    phase = "undefined offsets and unmapped space";
    check_read(20'h0006c);
    check_write(20'h0006c, 32'h1, 4'hf);
    check_write(20'h00ffc, 32'h1, 4'hf);
    check_read(20'h03000);
    check_write(20'h0f000, 32'h1, 4'hf);
    check_read(20'h90000);
    check_write(20'hffffc, 32'h1, 4'hf);

    // every region, with errors
    phase = "every region";
    for (int region_index = 0; region_index < 8; region_index++) begin
      check_write(region_base[region_index] + 20'h10, 32'hdeadbeef, 4'hf);
      check_read(region_base[region_index] + 20'h10);
      check_write(region_base[region_index] + 20'h14, 32'h12345678, 4'b0101);
      check_read(region_base[region_index] + 20'h14);
      check_write(region_base[region_index] + 20'hffc, 32'h1, 4'hf);
      check_read(region_base[region_index] + 20'hffc);
    end

    // LOCAL_MAC: the low word is staged and committed with the high word, on its response edge
    phase = "MAC staging";
    check_write(20'h00010, 32'h11223344, 4'hf);
    check_read(20'h00010);
    check_config();
    check_write(20'h00014, 32'h00005566, 4'hf);
    check_read(20'h00010);
    check_config();
    check_write(20'h00014, 32'h00007788, 4'b0001);
    check_read(20'h00010);
    check_config();
    check_write(20'h00010, 32'haabbccdd, 4'b0110);
    check_write(20'h00010, 32'h000000ee, 4'b0001);
    check_write(20'h00018, 32'h0a000001, 4'hf);
    check_config();
    check_write(20'h00014, 32'h00009900, 4'b0010);
    check_config();
    repeat (300) begin
      case ($urandom_range(0, 3))
        0: check_write(20'h00010, $urandom, 4'($urandom), $urandom_range(0, 2));
        1: check_write(20'h00014, $urandom, 4'($urandom), $urandom_range(0, 2));
        2: check_read(20'h00010 + 4 * $urandom_range(0, 1));
        default: check_write(20'h00058 + 4 * $urandom_range(0, 3), $urandom, 4'($urandom));
      endcase
      check_config();
    end

    // THR_TICK_CYCLES: the range check on the merged field, and the edge of each change
    phase = "THR_TICK_CYCLES";
    check_write(20'h00068, 32'd64, 4'hf);
    check_write(20'h00068, 32'd63, 4'hf);
    check_write(20'h00068, 32'd0, 4'hf);
    check_write(20'h00068, 32'd65535, 4'hf);
    check_write(20'h00068, 32'h0001_0000, 4'hf);
    check_write(20'h00068, 32'hffff_0040, 4'hf);
    check_read(20'h00068);
    check_write(20'h00068, 32'h0000_0140, 4'hf);
    check_write(20'h00068, 32'h0000_0010, 4'b0001);
    check_read(20'h00068);
    check_write(20'h00068, 32'h0000_0040, 4'hf);
    check_write(20'h00068, 32'h0000_4010, 4'b0001);
    check_read(20'h00068);
    check_write(20'h00068, 32'h0000_0100, 4'hf);
    check_write(20'h00068, 32'h0000_0000, 4'b0010);
    check_write(20'h00068, 32'h0000_0000, 4'b0000);
    check_read(20'h00068);
    check_config();
    repeat (200) begin
      check_write(20'h00068, $urandom_range(0, 1) ? $urandom_range(0, 127) : $urandom,
                  4'($urandom), $urandom_range(0, 2));
      if ($urandom_range(0, 3) == 0) check_read(20'h00068);
      check_config();
    end
    if (tick_commits < 60) $error("only %0d THR_TICK_CYCLES changes seen", tick_commits);

    // interrupts: causes, mask, write one to clear, cause on the clearing edge
    phase = "interrupts";
    check_write(20'h0004c, 32'h0000_00ff, 4'hf);
    irq_cause <= 16'h0005;
    @(posedge clk);
    irq_cause <= 16'h0000;
    repeat (3) @(posedge clk);
    if (!irq[0]) $error("no interrupt");
    check_read(20'h00048);
    check_write(20'h00048, 32'h0000_0001, 4'hf);
    check_read(20'h00048);
    irq_cause <= 16'h0100;
    check_write(20'h00048, 32'h0000_0104, 4'hf);
    irq_cause <= 16'h0000;
    repeat (2) @(posedge clk);
    check_read(20'h00048);
    irq_cause <= 16'h0400;
    fork
      check_write(20'h00048, 32'h0000_0400, 4'hf);
      repeat (40) @(posedge clk);
    join
    irq_cause <= 16'h0000;
    check_read(20'h00048);
    check_write(20'h00048, 32'h0000_ffff, 4'hf);
    check_read(20'h00048);
    for (int delay = 0; delay < 10; delay++) begin
      irq_cause <= 16'h0200;
      @(posedge clk);
      irq_cause <= 16'h0000;
      fork
        check_write(20'h00048, 32'h0000_0200, 4'hf);
        begin
          repeat (delay) @(posedge clk);
          irq_cause <= 16'h0200;
          @(posedge clk);
          irq_cause <= 16'h0000;
        end
      join
      repeat (3) @(posedge clk);
      check_read(20'h00048);
    end

    // cycle counter: reading LO latches HI, including across a carry
    phase = "cycle counter";
    axil_read(20'h00050, data, resp);
    first_time[31:0] = data;
    axil_read(20'h00054, data, resp);
    first_time[63:32] = data;
    axil_read(20'h00050, data, resp);
    second_time[31:0] = data;
    axil_read(20'h00054, data, resp);
    second_time[63:32] = data;
    if (second_time <= first_time || second_time - first_time > 40)
      $error("cycle counter %h then %h", first_time, second_time);
    for (int distance = 0; distance < 16; distance++) begin
      @(negedge clk);
      u_dut.cycle_lo_reg   = 32'hffff_ffff - distance;
      u_dut.cycle_hi_reg   = 32'h0000_0003;
      u_dut.cycle_wrap_reg = distance == 0;
      axil_read(20'h00050, data, resp);
      first_time[31:0] = data;
      axil_read(20'h00054, data, resp);
      first_time[63:32] = data;
      if (first_time < 64'h3_ffff_ff00 || first_time > 64'h4_0000_0020)
        $error("cycle counter read as %h across a carry", first_time);
      checks++;
    end
    second_time = 0;
    @(negedge clk);
    u_dut.cycle_lo_reg = 32'hffff_ff00;
    u_dut.cycle_hi_reg = 32'h0000_0007;
    repeat (20) begin
      axil_read(20'h00050, data, resp);
      first_time[31:0] = data;
      repeat ($urandom_range(0, 20)) @(posedge clk);
      axil_read(20'h00054, data, resp);
      first_time[63:32] = data;
      if (first_time < 64'h7_ffff_ff00 || first_time > 64'h8_0000_0400 || first_time < second_time)
        $error("cycle counter read as %h after %h", first_time, second_time);
      if (cycle_count[63:32] == 32'h8 && cycle_count[31:0] > 32'h400)
        $error("cycle counter %h ran past the window", cycle_count);
      second_time = first_time;
      checks++;
    end

    // back to back with backpressure, and write data ahead of or behind its address
    phase = "back to back with backpressure";
    backpressure = 40;
    repeat (1500) random_access();
    backpressure = 0;
    repeat (300) random_access();
    check_config();

    // a read and a write on the same edge: they alternate, starting with the
    phase = "a read and a write on the same edge";
    // read after a write and with the write after a read
    repeat (40) begin
      automatic bit first_write = $urandom_range(0, 1);
      automatic integer logged;
      if (first_write) check_write(20'h01000, 32'h1, 4'hf);
      else check_read(20'h01000);
      logged = region_log[0].size();
      fork
        check_write(20'h10020, $urandom, 4'hf);
        check_read(20'h10024);
      join
      if (region_log[0].size() != logged + 2)
        $error("simultaneous pair made %0d requests", region_log[0].size() - logged);
      else if (region_log[0][logged].we == first_write) $error("pair order did not alternate");
      order_checks++;
    end

    // rst and rst_bus on every phase of a read and of a write
    reset_phases(1'b0, LOCAL_IP);
    reset_phases(1'b0, 20'h20100);
    reset_phases(1'b0, 20'h80010);
    reset_phases(1'b1, LOCAL_IP);
    reset_phases(1'b1, 20'h20100);
    reset_phases(1'b1, 20'h80010);
    region_max_wait = 12;
    repeat (4) begin
      reset_phases(1'b0, 20'h10040);
      reset_phases(1'b1, 20'h10040);
    end
    for (int use_bus = 0; use_bus < 2; use_bus++) begin
      for (int length = 1; length < 4; length++) begin
        reset_pair_case("read behind a write response at reset", use_bus, 1'b1, 1'b1, length);
        reset_pair_case("write behind a read response at reset", use_bus, 1'b0, 1'b1, length);
        reset_pair_case("read and write taken together before reset", use_bus, 1'b1, 1'b0, length);
      end
    end
    for (int length = 1; length < 4; length++) drain_reset_case(4 - length, length);
    repeat (3) bus_reset_twice_case();
    wait_ended_by_rst_case();
    taken_on_bus_reset_case();

    // rst, rst_bus or both in mid-traffic
    phase = "resets in mid-traffic";
    repeat (90) begin
      automatic integer kind = $urandom_range(0, 2);
      automatic integer length = $urandom_range(1, 3);
      automatic bit is_write = $urandom_range(0, 1);
      automatic bit [19:0] addr = $urandom_range(0, 1) ? LOCAL_IP : 20'h20100;
      automatic bit in_global = addr == LOCAL_IP;
      automatic bit [31:0] value = $urandom;
      automatic bit [31:0] data;
      automatic bit [31:0] value_before = in_global ? global_model[LOCAL_IP[11:0]].value : region_value(addr);
      automatic bit [1:0] resp;
      automatic integer first_b;
      automatic integer first_r;
      automatic integer first_reset;
      automatic integer first_part;
      automatic integer last_part;
      automatic integer response;
      step();
      first_b = b_edges.size();
      first_r = r_edges.size();
      aw_edges.delete();
      w_edges.delete();
      ar_edges.delete();
      fork
        if (is_write) axil_write(addr, value, 4'hf, resp, $urandom_range(0, 2));
        else axil_read(addr, data, resp);
        begin
          repeat ($urandom_range(1, 10)) step();
          first_reset = now_edge + 1;
          case (kind)
            0: do_reset(length);
            1: do_bus_reset(length);
            default: do_bus_reset(length, 1'b1);
          endcase
        end
      join
      // the monitor may see the last edge after the access task does
      step();
      if (kind == 0) begin
        // every access gets its one response; one that rst met is refused
        first_part = is_write ? (aw_edges[0] < w_edges[0] ? aw_edges[0] : w_edges[0]) : ar_edges[0];
        last_part = is_write ? (aw_edges[0] > w_edges[0] ? aw_edges[0] : w_edges[0]) : ar_edges[0];
        response = is_write ? b_edges[first_b] : r_edges[first_r];
        if (first_part < first_reset && response >= first_reset) begin
          expect_response("an access met by rst in mid-traffic", is_write,
                          is_write ? first_b : first_r, met_response_edge(last_part, first_reset),
                          SLVERR, 32'd0);
        end else begin
          if (resp !== OKAY || (!is_write && data !== (response < first_reset ? value_before :
              in_global ? global_model[LOCAL_IP[11:0]].value : region_value(addr))))
            $error("%s access around rst in mid-traffic: resp %0d data %h, parts on %0d to %0d, response on %0d, rst from edge %0d",
                   is_write ? "write" : "read", resp, data, first_part, last_part, response,
                   first_reset);
          if (is_write && in_global && response >= first_reset)
            global_model[LOCAL_IP[11:0]].value = value;
          checks++;
        end
      end else begin
        // whether a write ended by rst_bus was made depends on its start, so LOCAL_IP is written again
        check_write(LOCAL_IP, $urandom, 4'hf);
      end
      region_hold[0] = 0;
      check_read(LOCAL_IP);
      check_read(20'h20100);
      check_config();
    end
    region_max_wait = 6;

    // the lean build: stubs read zero and the build register follows its parameters
    phase = "the lean build";
    do_reset(2);
    target = 1;
    check_read(20'h00008);
    check_read(20'h60000);
    check_write(20'h60004, 32'hffffffff, 4'hf);
    check_read(20'h60004);
    check_read(20'h70010);
    check_write(20'h01008, 32'h55aa55aa, 4'hf);
    check_read(20'h01008);
    repeat (200) random_access();
    target = 0;

    if (mac_commits < 50) $error("only %0d LOCAL_MAC commits seen", mac_commits);
    $display("PASS tb_mst_axil_regs checks=%0d order_checks=%0d mac_commits=%0d reset_cases=%0d",
             checks, order_checks, mac_commits, reset_cases, " cycles=%0d", cycle);
    $finish;
  end

endmodule
