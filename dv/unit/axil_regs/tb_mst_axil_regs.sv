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
  wire    [       63:0] cycle_count;

  mst_axil_regs #(
      .IRQ_W(IRQ_W)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .rst_bus           (1'b0),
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
      .rst_bus           (1'b0),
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

  function automatic bit [31:0] region_default(input integer region, input bit [19:0] addr);
    return {region[3:0], 8'h5a, addr} ^ 32'h13579bdf;
  endfunction

  for (genvar inst = 0; inst < 2; inst++) begin : g_region
    always @(posedge clk) begin
      region_ack[inst]   <= '0;
      region_err[inst]   <= 1'b0;
      region_rdata[inst] <= $urandom;
      if (rst) begin
        region_busy[inst] = 0;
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
      if (!rst && region_busy[inst]) begin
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
  integer             resets = 0;  // a transaction in flight is given up when this moves

  task automatic axil_write(input bit [19:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [1:0] resp, input integer w_delay = 0);
    integer resets_at_start = resets;
    fork
      begin
        awaddr  <= addr;
        awvalid <= 1'b1;
        do @(posedge clk); while (!awready[target] && resets == resets_at_start);
        awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        wdata  <= data;
        wstrb  <= strb;
        wvalid <= 1'b1;
        do @(posedge clk); while (!wready[target] && resets == resets_at_start);
        wvalid <= 1'b0;
      end
    join
    forever begin
      bready <= $urandom_range(0, 99) >= backpressure;
      @(posedge clk);
      if (bvalid[target] && bready || resets != resets_at_start) break;
    end
    resp = bresp[target];
    bready <= 1'b0;
  endtask

  task automatic axil_read(input bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    integer resets_at_start = resets;
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready[target] && resets == resets_at_start);
    arvalid <= 1'b0;
    forever begin
      rready <= $urandom_range(0, 99) >= backpressure;
      @(posedge clk);
      if (rvalid[target] && rready || resets != resets_at_start) break;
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
        || cfg_order_reserve !== global_model[12'h044].value[11:0])
      $error("configuration outputs differ from the register model");
    checks++;
  endtask

  function automatic bit [19:0] random_address();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return {8'h00, 4'h0, 6'($urandom_range(0, 26)), 2'($urandom)};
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

  task automatic do_reset(input integer cycles);
    resets++;
    rst <= 1'b1;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    bready <= 1'b0;
    rready <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
    global_reset();
    irq_model = '0;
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
      end
    join
    check_config();

    // reset values
    phase = "reset values";
    for (int offset = 0; offset < 12'h068; offset += 4) check_read(offset);
    check_config();

    // every register with random data and strobes
    phase = "every register with random data and strobes";
    repeat (20) begin
      for (int offset = 0; offset < 12'h068; offset += 4) begin
        check_write(offset, $urandom, 4'($urandom), $urandom_range(0, 3));
        check_read(offset);
      end
      check_config();
    end

    // undefined offsets and unmapped space
    phase = "undefined offsets and unmapped space";
    check_read(20'h00068);
    check_write(20'h00068, 32'h1, 4'hf);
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

    // reset in mid-transaction, then an access on the first edge after it
    phase = "reset in mid-transaction";
    region_max_wait = 12;
    repeat (30) begin
      // the master gives the transaction up when it sees the reset
      fork
        begin
          if ($urandom_range(0, 1)) axil_write(20'h20100, $urandom, 4'hf, resp);
          else axil_read(20'h40100, data, resp);
        end
        begin
          repeat ($urandom_range(1, 8)) @(posedge clk);
          do_reset($urandom_range(1, 3));
        end
      join
      check_write(20'h00010, $urandom, 4'hf);
      check_read(20'h00010);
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
    $display("PASS tb_mst_axil_regs checks=%0d order_checks=%0d mac_commits=%0d", checks,
             order_checks, mac_commits);
    $finish;
  end

endmodule
