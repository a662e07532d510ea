// First-light test of the whole block: registers, active open and the handshake on the wire.
`timescale 1ns / 1ps

module tb_mst_top_smoke #(
    parameter int SPEC_EN  = 1,
    parameter int INSTR_EN = 1
);

  localparam int WATCHDOG_CYCLES = 40_000;
  localparam int RESET_CYCLES = 12;
  localparam int FRAME_WAIT_CYCLES = 4_000;

  // ADDRESSES
  localparam logic [19:0] REG_ID = 20'h00000;
  localparam logic [19:0] REG_CONTROL = 20'h0000c;
  localparam logic [19:0] REG_LOCAL_MAC_LO = 20'h00010;
  localparam logic [19:0] REG_LOCAL_MAC_HI = 20'h00014;
  localparam logic [19:0] REG_LOCAL_IP = 20'h00018;
  localparam logic [19:0] ARP_BASE = 20'h01000;
  localparam logic [19:0] SESSION_BASE = 20'h10000;
  localparam logic [19:0] COMMAND_BASE = 20'h20000;
  localparam logic [19:0] TEMPLATE_BASE = 20'h40000;

  localparam logic [31:0] ID_VALUE = 32'h4d53_5430;
  localparam logic [3:0] STATE_ESTABLISHED = 4'd4;
  localparam logic [2:0] CMD_OPEN = 3'd1;

  // MII CHARACTERS
  localparam logic [7:0] IDLE = 8'h07;
  localparam logic [7:0] START = 8'hfb;
  localparam logic [7:0] TERM = 8'hfd;
  localparam logic [7:0] ERROR = 8'hfe;
  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [7:0] SFD = 8'hd5;

  // TCP FLAGS
  localparam logic [7:0] FLAG_SYN = 8'h02;
  localparam logic [7:0] FLAG_PSH = 8'h08;
  localparam logic [7:0] FLAG_ACK = 8'h10;

  // STRATEGY PORT
  localparam logic [1:0] OP_ARM = 2'd0;
  localparam logic [1:0] OP_FIELD = 2'd1;
  localparam logic [3:0] STATUS_SENT = 4'd0;

  // THE ORDER
  localparam int TEMPLATE = 5;
  localparam int TAG = 2;
  localparam int ORDER_LEN = 24;
  localparam int FIELD_OFFSET = 6;
  localparam int FIELD_WIDTH = 4;
  localparam logic [1:0] FIELD_BIN_BE = 2'd0;
  localparam logic [63:0] FIELD_VALUE = 64'h0000_0000_0bad_cafe;
  localparam logic [31:0] FIELD_LIMIT = 32'h1000_0000;

  // THE CONNECTION
  localparam logic [47:0] LOCAL_MAC = 48'h02_00_00_aa_bb_01;
  localparam logic [47:0] PEER_MAC = 48'h02_00_00_cc_dd_02;
  localparam logic [31:0] LOCAL_IP = 32'h0a_00_00_01;
  localparam logic [31:0] PEER_IP = 32'h0a_00_00_02;
  localparam logic [15:0] LOCAL_PORT = 16'd40001;
  localparam logic [15:0] PEER_PORT = 16'd9001;
  localparam logic [15:0] LOCAL_MSS = 16'd1460;
  localparam logic [3:0] NO_WSCALE = 4'd15;
  localparam logic [31:0] ISS = 32'hfffffff0;  // close to the wrap on purpose
  localparam logic [31:0] PEER_ISS = 32'h7000_0000;
  localparam logic [15:0] PEER_WINDOW = 16'd65535;
  localparam int SESSION = 3;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_bus = 1'b1;

  always #1.28 clk = ~clk;

  // The engine registers each reset port once, so its reset is high on an edge when the port was
  // sampled high on the edge before. The monitors read the engine's reset, and the bound checkers
  // start after the first edge, which loads the engine's reset registers.
  logic engine_rst = 1'b1;
  always @(posedge clk) engine_rst <= rst;

  initial begin
    $assertoff;
    @(negedge clk);
    $asserton;
  end

  // DUT PORTS
  wire  [ 63:0] m_mii_tx_data;
  wire  [  7:0] m_mii_tx_ctrl;
  logic [ 63:0] s_mii_rx_data = {8{IDLE}};
  logic [  7:0] s_mii_rx_ctrl = 8'hff;
  logic         s_strat_valid = 1'b0;
  logic [  1:0] s_strat_op = '0;
  logic [  1:0] s_strat_tag = '0;
  logic [  5:0] s_strat_session = '0;
  logic [  2:0] s_strat_template = '0;
  logic [  1:0] s_strat_field = '0;
  logic [ 63:0] s_strat_value = '0;
  logic         s_strat_commit = 1'b0;
  logic         s_strat_abort = 1'b0;
  wire          s_strat_ready;
  wire          m_strat_status_valid;
  wire  [  1:0] m_strat_status_tag;
  wire  [ 15:0] m_strat_status_order_id;
  wire  [  5:0] m_strat_status_session;
  wire  [  3:0] m_strat_status_code;
  logic [ 19:0] s_axil_awaddr = '0;
  logic         s_axil_awvalid = 1'b0;
  wire          s_axil_awready;
  logic [ 31:0] s_axil_wdata = '0;
  logic [  3:0] s_axil_wstrb = '0;
  logic         s_axil_wvalid = 1'b0;
  wire          s_axil_wready;
  wire  [  1:0] s_axil_bresp;
  wire          s_axil_bvalid;
  logic         s_axil_bready = 1'b0;
  logic [ 19:0] s_axil_araddr = '0;
  logic         s_axil_arvalid = 1'b0;
  wire          s_axil_arready;
  wire  [ 31:0] s_axil_rdata;
  wire  [  1:0] s_axil_rresp;
  wire          s_axil_rvalid;
  logic         s_axil_rready = 1'b0;
  wire  [  3:0] m_axi_awid;
  wire  [ 63:0] m_axi_awaddr;
  wire  [  7:0] m_axi_awlen;
  wire  [  2:0] m_axi_awsize;
  wire  [  1:0] m_axi_awburst;
  wire          m_axi_awvalid;
  wire  [127:0] m_axi_wdata;
  wire  [ 15:0] m_axi_wstrb;
  wire          m_axi_wlast;
  wire          m_axi_wvalid;
  wire          m_axi_bready;
  wire  [  3:0] m_axi_arid;
  wire  [ 63:0] m_axi_araddr;
  wire  [  7:0] m_axi_arlen;
  wire  [  2:0] m_axi_arsize;
  wire  [  1:0] m_axi_arburst;
  wire          m_axi_arvalid;
  wire          m_axi_rready;
  wire          irq;

  mst_toe #(
      .SPEC_EN (SPEC_EN),
      .INSTR_EN(INSTR_EN)
  ) u_dut (
      .clk                    (clk),
      .rst                    (rst),
      .rst_bus                (rst_bus),
      .m_mii_tx_data          (m_mii_tx_data),
      .m_mii_tx_ctrl          (m_mii_tx_ctrl),
      .s_mii_rx_data          (s_mii_rx_data),
      .s_mii_rx_ctrl          (s_mii_rx_ctrl),
      .s_strat_valid          (s_strat_valid),
      .s_strat_ready          (s_strat_ready),
      .s_strat_op             (s_strat_op),
      .s_strat_tag            (s_strat_tag),
      .s_strat_session        (s_strat_session),
      .s_strat_template       (s_strat_template),
      .s_strat_field          (s_strat_field),
      .s_strat_value          (s_strat_value),
      .s_strat_commit         (s_strat_commit),
      .s_strat_abort          (s_strat_abort),
      .m_strat_status_valid   (m_strat_status_valid),
      .m_strat_status_tag     (m_strat_status_tag),
      .m_strat_status_order_id(m_strat_status_order_id),
      .m_strat_status_session (m_strat_status_session),
      .m_strat_status_code    (m_strat_status_code),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (3'd0),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (3'd0),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (1'b1),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (1'b1),
      .m_axi_bid              (4'd0),
      .m_axi_bresp            (2'd0),
      .m_axi_bvalid           (1'b0),
      .m_axi_bready           (m_axi_bready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (1'b1),
      .m_axi_rid              (4'd0),
      .m_axi_rdata            (128'd0),
      .m_axi_rresp            (2'd0),
      .m_axi_rlast            (1'b0),
      .m_axi_rvalid           (1'b0),
      .m_axi_rready           (m_axi_rready),
      .irq                    (irq)
  );

  // BOOKKEEPING
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // REFERENCE ARITHMETIC
  // CRC-32 of IEEE 802.3, reflected, one byte at a time.
  function automatic logic [31:0] crc32(input byte unsigned data[$]);
    logic [31:0] crc = 32'hffff_ffff;
    foreach (data[i]) begin
      crc = crc ^ {24'd0, data[i]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // RFC 1071 sum of bytes from first for count bytes, folded, not inverted.
  function automatic logic [15:0] ones_sum(input byte unsigned data[$], input int first,
                                           input int count, input logic [31:0] start);
    logic [31:0] sum = start;
    for (int i = 0; i < count; i += 2) begin
      logic [15:0] word;
      word[15:8] = data[first+i];
      word[7:0] = (i + 1 < count) ? data[first+i+1] : 8'h00;
      sum = sum + {16'd0, word};
      sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
    end
    return sum[15:0];
  endfunction

  function automatic logic [31:0] pseudo_sum(input logic [31:0] source, input logic [31:0] dest,
                                             input int tcp_length);
    logic [31:0] sum;
    sum = {16'd0, source[31:16]} + {16'd0, source[15:0]} + {16'd0, dest[31:16]} +
        {16'd0, dest[15:0]} + 32'd6 + tcp_length;
    sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
    return sum;
  endfunction

  function automatic logic [31:0] get32(input byte unsigned data[$], input int at);
    return {data[at], data[at+1], data[at+2], data[at+3]};
  endfunction

  function automatic logic [15:0] get16(input byte unsigned data[$], input int at);
    return {data[at], data[at+1]};
  endfunction

  // Registered outputs hold their start state until the first edge in reset, so the reset
  // checks begin one edge later. At power-on that is the second edge, because the first one only
  // loads the engine's reset registers, so the count starts below 0.
  int reset_edges = -1;
  always @(posedge clk) reset_edges <= engine_rst ? reset_edges + 1 : 0;
  wire reset_settled = engine_rst && reset_edges > 0;

  // TRANSMIT MONITOR
  // Frames are collected byte by byte from the lanes. Between frames every lane must idle.
  typedef struct {
    byte unsigned bytes[$];
    bit errored;
    longint end_cycle;
  } frame_t;

  frame_t tx_frames[$];
  int tx_state = 0;  // 0 idle, 1 preamble, 2 frame data
  frame_t tx_current;
  int idle_faults = 0;

  always @(posedge clk) begin
    logic [7:0] value;
    logic is_ctrl;
    for (int lane = 0; lane < 8; lane++) begin
      value   = m_mii_tx_data[8*lane+:8];
      is_ctrl = m_mii_tx_ctrl[lane];
      if (engine_rst) begin
        tx_state = 0;
        if (reset_settled && !(is_ctrl && value == IDLE)) idle_faults++;
      end else begin
        case (tx_state)
          0: begin
            if (is_ctrl && value == START) begin
              tx_state = 1;
              tx_current.bytes.delete();
              tx_current.errored = 1'b0;
            end else if (!(is_ctrl && value == IDLE)) begin
              idle_faults++;
            end
          end
          1: begin
            if (!is_ctrl && value == SFD) tx_state = 2;
            else if (is_ctrl || value != PREAMBLE) idle_faults++;
          end
          default: begin
            if (!is_ctrl) begin
              tx_current.bytes.push_back(value);
            end else begin
              if (value == ERROR) tx_current.errored = 1'b1;
              if (value == TERM) begin
                tx_current.end_cycle = cycle;
                tx_frames.push_back(tx_current);
                tx_state = 0;
              end else if (value != ERROR) begin
                idle_faults++;
              end
            end
          end
        endcase
      end
    end
  end

  // RESET BEHAVIOUR
  // Every ready and valid output must be low while the engine's reset is high.
  int reset_faults = 0;
  always @(posedge clk) begin
    if (reset_settled) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid ||
          s_strat_ready || m_strat_status_valid || m_axi_awvalid || m_axi_wvalid ||
          m_axi_arvalid || m_axi_bready || m_axi_rready || irq) begin
        reset_faults++;
      end
    end
  end

  // RECEIVE DRIVER
  byte unsigned rx_byte[$];
  bit rx_ctrl[$];

  always @(negedge clk) begin
    for (int lane = 0; lane < 8; lane++) begin
      if (rx_byte.size() != 0) begin
        s_mii_rx_data[8*lane+:8] <= rx_byte.pop_front();
        s_mii_rx_ctrl[lane] <= rx_ctrl.pop_front();
      end else begin
        s_mii_rx_data[8*lane+:8] <= IDLE;
        s_mii_rx_ctrl[lane] <= 1'b1;
      end
    end
  end

  task automatic send_rx_frame(input byte unsigned frame[$]);
    byte unsigned body[$] = frame;
    logic [31:0] fcs;
    while (body.size() < 60) body.push_back(8'h00);
    fcs = crc32(body);
    for (int i = 0; i < 4; i++) body.push_back(fcs[8*i+:8]);
    while (rx_byte.size() % 8 != 0) begin
      rx_byte.push_back(IDLE);
      rx_ctrl.push_back(1'b1);
    end
    for (int i = 0; i < 8; i++) begin
      rx_byte.push_back(IDLE);
      rx_ctrl.push_back(1'b1);
    end
    rx_byte.push_back(START);
    rx_ctrl.push_back(1'b1);
    for (int i = 0; i < 6; i++) begin
      rx_byte.push_back(PREAMBLE);
      rx_ctrl.push_back(1'b0);
    end
    rx_byte.push_back(SFD);
    rx_ctrl.push_back(1'b0);
    foreach (body[i]) begin
      rx_byte.push_back(body[i]);
      rx_ctrl.push_back(1'b0);
    end
    rx_byte.push_back(TERM);
    rx_ctrl.push_back(1'b1);
  endtask

  // STRATEGY PORT
  typedef struct {
    logic [1:0]  tag;
    logic [15:0] order_id;
    logic [5:0]  session;
    logic [3:0]  code;
  } status_t;

  status_t statuses[$];

  always @(posedge clk) begin
    if (!engine_rst && m_strat_status_valid) begin
      statuses.push_back('{m_strat_status_tag, m_strat_status_order_id, m_strat_status_session,
                         m_strat_status_code});
    end
  end

  task automatic strat_beat(input logic [1:0] op, input int tag, input int session,
                            input int template, input int field, input logic [63:0] value,
                            input bit commit);
    int wait_cycles = 0;
    @(negedge clk);
    s_strat_valid    = 1'b1;
    s_strat_op       = op;
    s_strat_tag      = 2'(tag);
    s_strat_session  = 6'(session);
    s_strat_template = 3'(template);
    s_strat_field    = 2'(field);
    s_strat_value    = value;
    s_strat_commit   = commit;
    s_strat_abort    = 1'b0;
    do begin
      @(posedge clk);
      if (++wait_cycles > 100) $fatal(1, "strategy beat not accepted");
    end while (!s_strat_ready);
    @(negedge clk);
    s_strat_valid = 1'b0;
  endtask

  // AXI4-LITE TASKS
  task automatic axil_write(input logic [19:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    int wait_cycles = 0;
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hf;
    s_axil_wvalid  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1;
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
      if (++wait_cycles > 100) $fatal(1, "write to %h not accepted", addr);
    end
    s_axil_bready = 1'b1;
    do begin
      @(posedge clk);
      if (++wait_cycles > 200) $fatal(1, "write to %h not answered", addr);
    end while (!s_axil_bvalid);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [19:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int wait_cycles = 0;
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    do begin
      @(posedge clk);
      if (++wait_cycles > 100) $fatal(1, "read of %h not accepted", addr);
    end while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do begin
      @(posedge clk);
      if (++wait_cycles > 200) $fatal(1, "read of %h not answered", addr);
    end while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic write_ok(input logic [19:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check(resp == 2'b00, $sformatf("write of %h to %h: response %0d", data, addr, resp));
  endtask

  task automatic read_value(input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp == 2'b00, $sformatf("read of %h: response %0d", addr, resp));
  endtask

  // FRAME CHECKS
  task automatic wait_frame(input string what, output frame_t frame);
    int waited = 0;
    while (tx_frames.size() == 0) begin
      @(posedge clk);
      if (++waited > FRAME_WAIT_CYCLES) $fatal(1, "%s: no frame on the wire", what);
    end
    frame = tx_frames.pop_front();
  endtask

  // Checks FCS, Ethernet, IPv4 and TCP headers and both checksums. Returns the TCP offset.
  task automatic check_tcp_frame(input string what, input frame_t frame, input logic [31:0] seq,
                                 input logic [31:0] ack, input logic [7:0] flags,
                                 output int tcp_at);
    byte unsigned bytes[$] = frame.bytes;
    byte unsigned body[$];
    int length = bytes.size();
    int ip_total;
    int tcp_length;
    logic [31:0] fcs;
    logic [15:0] ip_sum;
    logic [15:0] tcp_sum;

    check(!frame.errored, $sformatf("%s: frame ends with error characters", what));
    check(length >= 64, $sformatf("%s: frame of %0d bytes with FCS", what, length));
    if (length < 64) return;
    body = bytes[0:length-5];
    fcs  = crc32(body);
    check({bytes[length-1], bytes[length-2], bytes[length-3], bytes[length-4]} == fcs, $sformatf(
          "%s: FCS %02x%02x%02x%02x, expected %08x",
          what,
          bytes[length-1],
          bytes[length-2],
          bytes[length-3],
          bytes[length-4],
          fcs
          ));

    // ethernet
    check({bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]} == PEER_MAC, $sformatf(
          "%s: destination MAC", what));
    check({bytes[6], bytes[7], bytes[8], bytes[9], bytes[10], bytes[11]} == LOCAL_MAC, $sformatf(
          "%s: source MAC", what));
    check(get16(bytes, 12) == 16'h0800, $sformatf("%s: ethertype %h", what, get16(bytes, 12)));

    // IPv4
    check(bytes[14] == 8'h45, $sformatf("%s: version and IHL %h", what, bytes[14]));
    ip_total = get16(bytes, 16);
    check(ip_total >= 40 && 14 + ip_total <= length - 4, $sformatf(
          "%s: IPv4 total length %0d in a frame of %0d", what, ip_total, length));
    if (!(ip_total >= 40 && 14 + ip_total <= length - 4)) return;
    check(bytes[22] != 0, $sformatf("%s: TTL 0", what));
    check(bytes[23] == 8'd6, $sformatf("%s: protocol %0d", what, bytes[23]));
    check(get32(bytes, 26) == LOCAL_IP, $sformatf("%s: source IP %h", what, get32(bytes, 26)));
    check(get32(bytes, 30) == PEER_IP, $sformatf("%s: destination IP %h", what, get32(bytes, 30)));
    ip_sum = ones_sum(bytes, 14, 20, 32'd0);
    check(ip_sum == 16'hffff, $sformatf("%s: IPv4 header sums to %h", what, ip_sum));

    // TCP
    tcp_at = 34;
    tcp_length = ip_total - 20;
    check(get16(bytes, tcp_at) == LOCAL_PORT, $sformatf("%s: source port", what));
    check(get16(bytes, tcp_at + 2) == PEER_PORT, $sformatf("%s: destination port", what));
    check(get32(bytes, tcp_at + 4) == seq, $sformatf(
          "%s: SEQ %h, expected %h", what, get32(bytes, tcp_at + 4), seq));
    check(get32(bytes, tcp_at + 8) == ack, $sformatf(
          "%s: ACK %h, expected %h", what, get32(bytes, tcp_at + 8), ack));
    check(bytes[tcp_at+13] == flags, $sformatf(
          "%s: flags %h, expected %h", what, bytes[tcp_at+13], flags));
    check(bytes[tcp_at+12][7:4] >= 5 && 4 * bytes[tcp_at+12][7:4] <= tcp_length, $sformatf(
          "%s: data offset %0d", what, bytes[tcp_at+12][7:4]));
    tcp_sum = ones_sum(bytes, tcp_at, tcp_length, pseudo_sum(LOCAL_IP, PEER_IP, tcp_length));
    check(tcp_sum == 16'hffff, $sformatf(
          "%s: TCP segment with pseudo-header sums to %h", what, tcp_sum));
  endtask

  // Returns the value of the MSS option, or -1 without one.
  function automatic int find_mss(input byte unsigned bytes[$], input int tcp_at);
    int options_end = tcp_at + 4 * bytes[tcp_at+12][7:4];
    int at = tcp_at + 20;
    while (at < options_end) begin
      case (bytes[at])
        8'd0: return -1;
        8'd1: at++;
        8'd2: return int'(get16(bytes, at + 2));
        default: at += (bytes[at+1] < 2) ? options_end : bytes[at+1];
      endcase
    end
    return -1;
  endfunction

  function automatic byte unsigned placeholder(input int index);
    return 8'h41 + 8'(index % 26);
  endfunction

  // SEGMENTS OF THE PEER
  function automatic void peer_segment(output byte unsigned frame[$], input logic [31:0] seq,
                                       input logic [31:0] ack, input logic [7:0] flags,
                                       input bit with_mss);
    int tcp_length = with_mss ? 24 : 20;
    logic [15:0] sum;
    frame.delete();
    for (int i = 5; i >= 0; i--) frame.push_back(LOCAL_MAC[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.push_back(PEER_MAC[8*i+:8]);
    frame.push_back(8'h08);
    frame.push_back(8'h00);

    // IPv4, checksum at 24
    frame.push_back(8'h45);
    frame.push_back(8'h00);
    frame.push_back(8'((20 + tcp_length) >> 8));
    frame.push_back(8'(20 + tcp_length));
    frame.push_back(8'h12);
    frame.push_back(8'h34);
    frame.push_back(8'h40);
    frame.push_back(8'h00);
    frame.push_back(8'd64);
    frame.push_back(8'd6);
    frame.push_back(8'h00);
    frame.push_back(8'h00);
    for (int i = 3; i >= 0; i--) frame.push_back(PEER_IP[8*i+:8]);
    for (int i = 3; i >= 0; i--) frame.push_back(LOCAL_IP[8*i+:8]);
    sum = ~ones_sum(frame, 14, 20, 32'd0);
    frame[24] = sum[15:8];
    frame[25] = sum[7:0];

    // TCP, checksum at 50
    frame.push_back(PEER_PORT[15:8]);
    frame.push_back(PEER_PORT[7:0]);
    frame.push_back(LOCAL_PORT[15:8]);
    frame.push_back(LOCAL_PORT[7:0]);
    for (int i = 3; i >= 0; i--) frame.push_back(seq[8*i+:8]);
    for (int i = 3; i >= 0; i--) frame.push_back(ack[8*i+:8]);
    frame.push_back(8'((tcp_length / 4) << 4));
    frame.push_back(flags);
    frame.push_back(PEER_WINDOW[15:8]);
    frame.push_back(PEER_WINDOW[7:0]);
    frame.push_back(8'h00);
    frame.push_back(8'h00);
    frame.push_back(8'h00);
    frame.push_back(8'h00);
    if (with_mss) begin
      frame.push_back(8'd2);
      frame.push_back(8'd4);
      frame.push_back(LOCAL_MSS[15:8]);
      frame.push_back(LOCAL_MSS[7:0]);
    end
    sum = ~ones_sum(frame, 34, tcp_length, pseudo_sum(PEER_IP, LOCAL_IP, tcp_length));
    frame[50] = sum[15:8];
    frame[51] = sum[7:0];
  endfunction

  // TEST
  initial begin
    logic [31:0] value;
    logic [1:0] resp;
    frame_t frame;
    byte unsigned segment[$];
    int tcp_at;
    int mss;
    int waited;
    int payload_at;

    // Reset, then a read of ID refused on the edge that samples the ports low, while the engine
    // is still in reset, and accepted on the first edge after the engine's reset.
    repeat (RESET_CYCLES) @(negedge clk);
    rst_bus = 1'b0;
    rst = 1'b0;
    s_axil_araddr = REG_ID;
    s_axil_arvalid = 1'b1;
    @(posedge clk);
    check(!s_axil_arready, "ID read accepted on the last edge of the engine's reset");
    @(posedge clk);
    check(s_axil_arready, "ID read not accepted on the first edge after reset");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > 100) $fatal(1, "ID read not answered");
    end while (!s_axil_rvalid);
    check(s_axil_rdata == ID_VALUE && s_axil_rresp == 2'b00, $sformatf(
          "ID reads %h response %0d", s_axil_rdata, s_axil_rresp));
    @(negedge clk);
    s_axil_rready = 1'b0;
    check(reset_faults == 0, $sformatf(
          "%0d cycles with a ready or valid high in reset", reset_faults));

    // Local addresses and the session
    write_ok(REG_LOCAL_MAC_LO, LOCAL_MAC[31:0]);
    write_ok(REG_LOCAL_MAC_HI, {16'd0, LOCAL_MAC[47:32]});
    write_ok(REG_LOCAL_IP, LOCAL_IP);
    write_ok(ARP_BASE + 20'h0, PEER_IP);
    write_ok(ARP_BASE + 20'h4, PEER_MAC[31:0]);
    write_ok(ARP_BASE + 20'h8, {16'd0, PEER_MAC[47:32]});
    write_ok(ARP_BASE + 20'hc, 32'd1);
    write_ok(SESSION_BASE + SESSION * 256 + 20'h00, PEER_IP);
    write_ok(SESSION_BASE + SESSION * 256 + 20'h04, {PEER_PORT, LOCAL_PORT});
    write_ok(SESSION_BASE + SESSION * 256 + 20'h0c, {11'd0, 1'b0, NO_WSCALE, LOCAL_MSS});
    write_ok(SESSION_BASE + SESSION * 256 + 20'h14, 32'd65535);
    write_ok(SESSION_BASE + SESSION * 256 + 20'h1c, 32'd1);
    write_ok(REG_CONTROL, 32'd3);
    read_value(SESSION_BASE + SESSION * 256 + 20'h5c, value);
    check(value == PEER_MAC[31:0], $sformatf("resolved peer MAC reads %h", value));
    check(tx_frames.size() == 0 && idle_faults == 0, "wire not idle before the open");

    // Active open with a chosen ISS
    write_ok(COMMAND_BASE + 20'h4, ISS);
    write_ok(COMMAND_BASE + 20'h0, {15'd0, 1'b1, 2'd0, 6'(SESSION), 5'd0, CMD_OPEN});
    wait_frame("SYN", frame);
    check_tcp_frame("SYN", frame, ISS, 32'd0, FLAG_SYN, tcp_at);
    mss = find_mss(frame.bytes, tcp_at);
    check(mss == LOCAL_MSS, $sformatf("SYN: MSS option %0d, expected %0d", mss, LOCAL_MSS));
    $display("SYN checked: %0d bytes on the wire", frame.bytes.size());

    // The peer answers with a SYN-ACK, and an ACK must follow.
    peer_segment(segment, PEER_ISS, ISS + 32'd1, FLAG_SYN | FLAG_ACK, 1'b1);
    send_rx_frame(segment);
    wait_frame("ACK of the SYN-ACK", frame);
    check_tcp_frame("ACK of the SYN-ACK", frame, ISS + 32'd1, PEER_ISS + 32'd1, FLAG_ACK, tcp_at);
    read_value(SESSION_BASE + SESSION * 256 + 20'h40, value);
    check(value[3:0] == STATE_ESTABLISHED, $sformatf(
          "session state %0d after the handshake", value[3:0]));
    $display("handshake checked: session state %0d", value[3:0]);

    // Conservative order: template, ARM, one binary field with the commit on its beat
    write_ok(TEMPLATE_BASE + 20'h000, SESSION * 8 + TEMPLATE);
    write_ok(TEMPLATE_BASE + 20'h00c, ORDER_LEN);
    write_ok(TEMPLATE_BASE + 20'h020, {
             1'b1, 7'd0, 4'd0, 2'd0, FIELD_BIN_BE, 3'd0, 5'(FIELD_WIDTH), 8'(FIELD_OFFSET)});
    write_ok(TEMPLATE_BASE + 20'h024, FIELD_LIMIT);
    write_ok(TEMPLATE_BASE + 20'h028, 32'd0);
    for (int word = 0; word < ORDER_LEN / 4; word++) begin
      for (int i = 0; i < 4; i++) value[8*i+:8] = placeholder(4 * word + i);
      write_ok(TEMPLATE_BASE + 20'h100 + 20'(4 * word), value);
    end
    write_ok(TEMPLATE_BASE + 20'h004, 32'd1);
    read_value(TEMPLATE_BASE + 20'h008, value);
    check(value[0] == 1'b1, $sformatf("template status %h after commit", value));

    strat_beat(OP_ARM, TAG, SESSION, TEMPLATE, 0, 64'd0, 1'b0);
    strat_beat(OP_FIELD, TAG, SESSION, TEMPLATE, 0, FIELD_VALUE, 1'b1);
    // A refused order ends in a status beat and no frame, which is reported with its code.
    waited = 0;
    while (tx_frames.size() == 0 && statuses.size() == 0) begin
      @(posedge clk);
      if (++waited > FRAME_WAIT_CYCLES) $fatal(1, "order: neither a frame nor a status beat");
    end
    repeat (20) @(posedge clk);
    if (tx_frames.size() == 0) begin
      check(1'b0, $sformatf("order: no frame, status beat code %0d", statuses[0].code));
    end else begin
      frame = tx_frames.pop_front();
      check_tcp_frame("order", frame, ISS + 32'd1, PEER_ISS + 32'd1, FLAG_ACK | FLAG_PSH, tcp_at);
      payload_at = tcp_at + 4 * frame.bytes[tcp_at+12][7:4];
      check(get16(frame.bytes, 16) == 16'(40 + ORDER_LEN + 4 * frame.bytes[tcp_at+12][7:4] - 20),
            $sformatf("order: IPv4 total length %0d", get16(frame.bytes, 16)));
      for (int i = 0; i < ORDER_LEN; i++) begin
        automatic byte unsigned expected = placeholder(i);
        if (i >= FIELD_OFFSET && i < FIELD_OFFSET + FIELD_WIDTH) begin
          expected = FIELD_VALUE[8*(FIELD_OFFSET+FIELD_WIDTH-1-i)+:8];
        end
        check(frame.bytes[payload_at+i] == expected, $sformatf(
              "order: payload byte %0d is %h, expected %h", i, frame.bytes[payload_at+i], expected
              ));
      end
      waited = 0;
      while (statuses.size() == 0) begin
        @(posedge clk);
        if (++waited > 200) $fatal(1, "order: no status beat");
      end
      check(
          statuses[0].tag == TAG && statuses[0].order_id == 16'd0 &&
            statuses[0].session == SESSION && statuses[0].code == STATUS_SENT,
          $sformatf(
          "order status: tag %0d id %0d session %0d code %0d",
          statuses[0].tag,
          statuses[0].order_id,
          statuses[0].session,
          statuses[0].code
          ));
    end

    repeat (50) @(posedge clk);
    check(tx_frames.size() == 0, $sformatf("%0d unexpected frames", tx_frames.size()));
    check(idle_faults == 0, $sformatf("%0d lanes broke the idle pattern", idle_faults));
    if (errors == 0) $display("PASS tb_mst_top_smoke: %0d checks", checks);
    else $fatal(1, "FAIL tb_mst_top_smoke: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule

// The same test on the builds without speculation and without instrumentation.
module tb_mst_top_smoke_nospec;
  tb_mst_top_smoke #(.SPEC_EN(0)) u_test ();
endmodule

module tb_mst_top_smoke_noinstr;
  tb_mst_top_smoke #(.INSTR_EN(0)) u_test ();
endmodule
