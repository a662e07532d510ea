`timescale 1ns / 1ps

module mst_bfm_selftest;

  import mst_types_pkg::*;
  import mst_model_pkg::*;
  import mst_bfm_pkg::*;
  import mst_strat_pkg::*;
  import mst_tb_pkg::*;

  `include "mst_defs.vh"

  logic   clk = 1'b0;
  longint edge_count = 0;
  logic   rst = 1'b1;
  int     errors;
  int     checks;
  string  out_dir;

  always #1.28 clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // TWO PCS MODELS BACK TO BACK
  wire [63:0] peer_to_engine_data;
  wire [ 7:0] peer_to_engine_ctrl;
  wire [63:0] engine_to_peer_data;
  wire [ 7:0] engine_to_peer_ctrl;

  mst_pcs_bfm pcs (
      .clk       (clk),
      .rst       (rst),
      .edge_count(edge_count),
      .tx_data   (engine_to_peer_data),
      .tx_ctrl   (engine_to_peer_ctrl),
      .rx_data   (peer_to_engine_data),
      .rx_ctrl   (peer_to_engine_ctrl)
  );

  mst_pcs_bfm engine_side (
      .clk       (clk),
      .rst       (rst),
      .edge_count(edge_count),
      .tx_data   (peer_to_engine_data),
      .tx_ctrl   (peer_to_engine_ctrl),
      .rx_data   (engine_to_peer_data),
      .rx_ctrl   (engine_to_peer_ctrl)
  );

  // AXI4 MEMORY UNDER A SMALL MASTER
  logic [  3:0] awid = '0;
  logic [ 63:0] awaddr = '0;
  logic [  7:0] awlen = '0;
  logic [  2:0] awsize = 3'd4;
  logic [  1:0] awburst = 2'b01;
  logic         awvalid = 1'b0;
  wire          awready;
  logic [127:0] wdata = '0;
  logic [ 15:0] wstrb = '1;
  logic         wlast = 1'b0;
  logic         wvalid = 1'b0;
  wire          wready;
  wire  [  3:0] bid;
  wire  [  1:0] bresp;
  wire          bvalid;
  logic         bready = 1'b1;
  logic [  3:0] arid = '0;
  logic [ 63:0] araddr = '0;
  logic [  7:0] arlen = '0;
  logic [  2:0] arsize = 3'd4;
  logic [  1:0] arburst = 2'b01;
  logic         arvalid = 1'b0;
  wire          arready;
  wire  [  3:0] rid;
  wire  [127:0] rdata;
  wire  [  1:0] rresp;
  wire          rlast;
  wire          rvalid;
  logic         rready = 1'b1;

  mst_axi_mem_bfm memory (
      .clk    (clk),
      .rst    (rst),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // AXI4-LITE MASTER AGAINST A SMALL REGISTER FILE
  wire [19:0] l_awaddr, l_araddr;
  wire [ 2:0] l_awprot, l_arprot;
  wire        l_awvalid, l_wvalid, l_bready, l_arvalid, l_rready;
  wire [31:0] l_wdata;
  wire [ 3:0] l_wstrb;
  logic       l_awready = 1'b0, l_wready = 1'b0, l_bvalid = 1'b0, l_arready = 1'b0, l_rvalid = 1'b0;
  logic [1:0] l_bresp = '0, l_rresp = '0;
  logic [31:0] l_rdata = '0;
  logic [31:0] regs[16];

  mst_axil_master_bfm axil (
      .clk    (clk),
      .rst    (rst),
      .awaddr (l_awaddr),
      .awprot (l_awprot),
      .awvalid(l_awvalid),
      .awready(l_awready),
      .wdata  (l_wdata),
      .wstrb  (l_wstrb),
      .wvalid (l_wvalid),
      .wready (l_wready),
      .bresp  (l_bresp),
      .bvalid (l_bvalid),
      .bready (l_bready),
      .araddr (l_araddr),
      .arprot (l_arprot),
      .arvalid(l_arvalid),
      .arready(l_arready),
      .rdata  (l_rdata),
      .rresp  (l_rresp),
      .rvalid (l_rvalid),
      .rready (l_rready)
  );

  // Accepts address and data together after a random wait, answers SLVERR above 0x40
  always @(posedge clk) begin
    l_awready <= 1'b0;
    l_wready <= 1'b0;
    l_arready <= 1'b0;
    if (l_bvalid && l_bready) l_bvalid <= 1'b0;
    if (l_rvalid && l_rready) l_rvalid <= 1'b0;
    if (l_awvalid && l_wvalid && !l_awready && !l_bvalid && $urandom_range(2) == 0) begin
      l_awready <= 1'b1;
      l_wready <= 1'b1;
      if (l_awaddr < 20'h40) regs[l_awaddr[5:2]] <= l_wdata;
      l_bresp <= (l_awaddr < 20'h40) ? 2'b00 : 2'b10;
      l_bvalid <= 1'b1;
    end
    if (l_arvalid && !l_arready && !l_rvalid && $urandom_range(2) == 0) begin
      l_arready <= 1'b1;
      l_rdata <= regs[l_araddr[5:2]];
      l_rresp <= (l_araddr < 20'h40) ? 2'b00 : 2'b10;
      l_rvalid <= 1'b1;
    end
  end

  // STRATEGY DRIVER AGAINST A READY PATTERN
  logic        s_ready;
  wire         s_valid, s_commit, s_abort;
  wire  [ 1:0] s_op, s_tag, s_field;
  wire  [ 5:0] s_session;
  wire  [ 2:0] s_template;
  wire  [63:0] s_value;
  logic        st_valid = 1'b0;
  logic [ 1:0] st_tag = '0;
  logic [15:0] st_order_id = '0;
  logic [ 5:0] st_session = '0;
  logic [ 3:0] st_code = '0;

  // ready is low on every edge divisible by 3
  always @(posedge clk) s_ready <= ((edge_count + 2) % 3) != 0;

  mst_strat_bfm strat (
      .clk            (clk),
      .rst            (rst),
      .edge_count     (edge_count),
      .valid          (s_valid),
      .ready          (s_ready),
      .op             (s_op),
      .tag            (s_tag),
      .session        (s_session),
      .template_id    (s_template),
      .field          (s_field),
      .value          (s_value),
      .commit         (s_commit),
      .abort          (s_abort),
      .status_valid   (st_valid),
      .status_tag     (st_tag),
      .status_order_id(st_order_id),
      .status_session (st_session),
      .status_code    (st_code)
  );

  // PCS AND PEER

  mst_peer peer;

  // Moves frames between the engine-side PCS, the peer and back, as the testbench does
  always @(negedge clk) begin
    bytes_t f;
    #0.5;
    if (peer != null) begin
      while (pcs.tx_frames.size() > 0) begin
        mst_wire_frame w;
        w = pcs.tx_frames.pop_front();
        if (w.status == FRAME_GOOD) peer.receive(w.without_fcs(), edge_count);
      end
      while (peer.pop_due(edge_count, f)) pcs.send_frame(f);
    end
  end

  function automatic bytes_t engine_segment(mst_session_cfg cfg, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags,
                                            int length, bit [7:0] fill);
    tcp_fields_t h;
    bytes_t payload;
    h.seq = seq;
    h.ack = ack;
    h.flags = flags;
    h.window = 16'h2000;
    h.tsval = 32'd5;
    h.tsecr = 32'd0;
    h.ip_id = 16'(seq);
    for (int i = 0; i < length; i++) payload.push_back(fill + 8'(i));
    return build_frame(cfg, h, payload);
  endfunction

  task automatic wait_engine_frames(int count);
    repeat (2000) begin
      if (engine_side.tx_frames.size() >= count) return;
      @(negedge clk);
    end
    check(1'b0, $sformatf("engine side holds %0d frames, %0d expected", engine_side.tx_frames.size(), count));
  endtask

  function automatic parsed_t next_from_peer();
    mst_wire_frame w;
    bytes_t body;
    parsed_t p;
    w = engine_side.tx_frames.pop_front();
    body = w.without_fcs();
    p = parse_frame(body);
    check(w.status == FRAME_GOOD && p.ok && p.ip_sum_ok && p.tcp_sum_ok, "peer frame fails the model's checks");
    return p;
  endfunction

  task automatic pcs_checks();
    mst_session_cfg cfg;
    bytes_t sent[$];
    int lanes[2];
    cfg = new();
    for (int k = 0; k < 24; k++) begin
      bytes_t f;
      engine_side.lane_mode = k % 3;
      engine_side.rx_ipg = 5 + k % 9;
      f = engine_segment(cfg, 32'h100 * k, 32'd1, 8'h18, 3 * k, 8'(k));
      sent.push_back(f);
      engine_side.send_frame(f);
    end
    repeat (2000) @(negedge clk);
    check(pcs.tx_frames.size() == 24, $sformatf("%0d of 24 frames seen", pcs.tx_frames.size()));
    lanes = '{0, 0};
    foreach (pcs.tx_frames[i]) begin
      bytes_t expected;
      expected = wire_frame(sent[i]);
      check(pcs.tx_frames[i].status == FRAME_GOOD && pcs.tx_frames[i].data == expected, $sformatf("frame %0d differs", i));
      lanes[pcs.tx_frames[i].lane4]++;
    end
    check(lanes[0] > 0 && lanes[1] > 0, "both start lanes seen");
    check(pcs.ipg_min >= 5, $sformatf("gap of %0d bytes", pcs.ipg_min));
    pcs.tx_frames.delete();

    // error end, bad FCS, and a frame cut by a new start
    engine_side.send_frame(sent[3], 1'b0, 1'b1);
    engine_side.send_frame(sent[4], 1'b1, 1'b0);
    repeat (200) @(negedge clk);
    check(pcs.tx_frames.size() == 2 && pcs.tx_frames[0].status == FRAME_ERROR_END &&
          pcs.tx_frames[1].status == FRAME_BAD_FCS, "error end and bad FCS detected");
    pcs.tx_frames.delete();
    check(pcs.tx_protocol_errors == 0, "no protocol error so far");
    pcs.expect_errors = 1;
    repeat (8) engine_side.push_lane(1'b1, 8'h07);
    engine_side.push_lane(1'b1, 8'hfb);
    repeat (6) engine_side.push_lane(1'b0, 8'h55);
    engine_side.push_lane(1'b0, 8'hd5);
    repeat (16) engine_side.push_lane(1'b0, 8'haa);
    repeat (8) engine_side.push_lane(1'b1, 8'h07);
    repeat (100) @(negedge clk);
    check(pcs.tx_frames.size() == 1 && pcs.tx_frames[0].status == FRAME_UNTERMINATED && pcs.tx_protocol_errors == 1,
          "unterminated frame detected");
    pcs.tx_frames.delete();
    pcs.tx_protocol_errors = 0;
  endtask

  task automatic peer_checks();
    mst_session_cfg cfg;
    parsed_t p;
    bit [31:0] iss, peer_seq;
    cfg = new();
    cfg.ts_on = 1'b1;
    cfg.wscale = 4'd2;
    iss = 32'hffff_fff0;
    peer = new();
    peer.delay_edges = 10;
    peer.conn[0].port = cfg.peer_port;
    peer.conn[0].dut_port = cfg.local_port;

    // handshake
    engine_side.send_frame(engine_segment(cfg, iss, 32'd0, 8'h02, 0, 8'h00));
    wait_engine_frames(1);
    p = next_from_peer();
    check(p.h.flags == 8'h12 && p.h.ack == iss + 1 && p.ts_present, "SYN-ACK from the peer");
    peer_seq = p.h.seq + 1;
    engine_side.send_frame(engine_segment(cfg, iss + 1, peer_seq, 8'h10, 0, 8'h00));
    repeat (100) @(negedge clk);
    check(peer.conn[0].state == PEER_ESTABLISHED, "peer established");

    // data across the wrap, cumulative ACKs
    for (int k = 0; k < 3; k++) engine_side.send_frame(engine_segment(cfg, iss + 1 + 10 * k, peer_seq, 8'h18, 10, 8'(k)));
    wait_engine_frames(3);
    repeat (3) p = next_from_peer();
    check(p.h.ack == iss + 31, $sformatf("cumulative ACK %08h", p.h.ack));

    // identical retransmission, then one with a changed byte
    peer.expect_errors = 1;
    engine_side.send_frame(engine_segment(cfg, iss + 11, peer_seq, 8'h18, 10, 8'd1));
    engine_side.send_frame(engine_segment(cfg, iss + 21, peer_seq, 8'h18, 10, 8'd9));
    wait_engine_frames(2);
    void'(next_from_peer());
    void'(next_from_peer());
    check(peer.conn[0].retransmissions == 2 && peer.conn[0].retransmit_mismatches == 1, "retransmission comparison");
    peer.conn[0].retransmit_mismatches = 0;

    // a lost segment brings a duplicate ACK
    peer.drop_in_count = 1;
    engine_side.send_frame(engine_segment(cfg, iss + 31, peer_seq, 8'h18, 10, 8'd3));
    engine_side.send_frame(engine_segment(cfg, iss + 41, peer_seq, 8'h18, 10, 8'd4));
    wait_engine_frames(1);
    p = next_from_peer();
    check(p.h.ack == iss + 31, "duplicate ACK after a loss");

    // window, duplicates, data and FIN from the peer
    peer.set_window(0, 16'd0, edge_count);
    wait_engine_frames(1);
    p = next_from_peer();
    check(p.h.window == 16'd0, "zero window advertised");
    peer.duplicate_percent = 100;
    peer.send_data(0, '{8'h31, 8'h32, 8'h33}, edge_count);
    wait_engine_frames(2);
    p = next_from_peer();
    check(p.payload_len == 3 && p.h.seq == peer_seq, "peer data");
    p = next_from_peer();
    check(p.payload_len == 3 && p.h.seq == peer_seq, "duplicated peer data");
    peer.duplicate_percent = 0;
    peer.send_rst(0, edge_count);
    wait_engine_frames(1);
    p = next_from_peer();
    check(p.h.flags[2], "RST from the peer");
    check(peer.checksum_errors == 0, "no checksum error at the peer");
  endtask

  task automatic axi_checks();
    bit [127:0] beat_data[16];
    memory.ready_percent = 60;
    memory.read_latency = 5;
    @(posedge clk);
    awaddr <= 64'h1000;
    awlen <= 8'd15;
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    for (int i = 0; i < 16; i++) begin
      beat_data[i] = {$urandom, $urandom, $urandom, $urandom};
      wdata <= beat_data[i];
      wlast <= (i == 15);
      wvalid <= 1'b1;
      do @(posedge clk); while (!wready);
    end
    wvalid <= 1'b0;
    do @(posedge clk); while (!bvalid);
    check(bresp == 2'b00, "write response");
    araddr <= 64'h1000;
    arlen <= 8'd15;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    for (int i = 0; i < 16; i++) begin
      do @(posedge clk); while (!rvalid);
      check(rdata == beat_data[i] && rlast == (i == 15), $sformatf("read beat %0d", i));
    end

    // a burst over a 4 KiB line is refused
    memory.expect_errors = 1;
    @(posedge clk);
    araddr <= 64'h1ff0;
    arlen <= 8'd1;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    repeat (40) @(posedge clk);
    check(memory.protocol_errors == 1, "4 KiB crossing reported");
    memory.protocol_errors = 0;
  endtask

  task automatic axil_checks();
    bit [31:0] value;
    bit [1:0] resp;
    for (int i = 0; i < 16; i++) axil.write_ok(20'(4 * i), 32'hc0de_0000 + i);
    for (int i = 0; i < 16; i++) begin
      axil.read_ok(20'(4 * i), value);
      check(value == 32'hc0de_0000 + i, $sformatf("register %0d read back %08h", i, value));
    end
    axil.write(20'h80, 32'd1, resp);
    check(resp == 2'b10, "SLVERR passed back");
  endtask

  task automatic strat_checks();
    mst_strat_beat b[6];
    longint base;
    base = edge_count + 6 - (edge_count % 3);
    for (int i = 0; i < 6; i++) begin
      b[i] = new(2'd1, 2'(i % 4), base + i);
      strat.post(b[i]);
    end
    strat.wait_accepted(b[5]);
    // ready is low on the first aimed edge, so the beats slip one by one
    foreach (b[i]) begin
      check(b[i].accepted_edge % 3 != 0, $sformatf("beat %0d accepted while ready was low", i));
      check(b[i].accepted_edge >= b[i].at_edge && (i == 0 || b[i].accepted_edge > b[i-1].accepted_edge),
            $sformatf("beat %0d accepted on edge %0d", i, b[i].accepted_edge));
    end
    check(b[0].accepted_edge == base + 1 && b[5].accepted_edge == base + 8, "beats taken on the first ready edges");
    check(strat.late_beats > 0, "late beats counted");

    // status beats
    @(negedge clk);
    st_valid = 1'b1;
    st_tag = 2'd2;
    st_order_id = 16'd77;
    st_session = 6'd5;
    st_code = 4'd3;
    @(negedge clk);
    st_valid = 1'b0;
    @(negedge clk);
    check(strat.status.size() == 1 && strat.status[0].order_id == 16'd77 && strat.status[0].code == 4'd3, "status beat captured");
  endtask

  // SCOREBOARD ON MODEL-BUILT ORDER FRAMES

  function automatic mst_strat_beat sb_beat(mst_scoreboard sb, bit [1:0] op, int field_index, bit [63:0] value,
                                            bit commit, bit abort, longint at_edge);
    mst_strat_beat b;
    b = new(op, 2'd1, at_edge);
    b.session = 6'd2;
    b.template_id = 3'd0;
    b.field = 2'(field_index);
    b.value = value;
    b.commit = commit;
    b.abort = abort;
    b.accepted_edge = at_edge;
    sb.on_beat(b);
    return b;
  endfunction

  function automatic void sb_status(mst_scoreboard sb, bit [3:0] code, bit [15:0] id, longint at_edge);
    strat_status_t st;
    st.tag = 2'd1;
    st.session = 6'd2;
    st.code = code;
    st.order_id = id;
    st.at_edge = at_edge;
    sb.on_status(st);
  endfunction

  task automatic scoreboard_checks();
    mst_scoreboard sb;
    mst_template t;
    mst_order o;
    mst_wire_frame w;
    tcp_fields_t h;
    mst_strat_beat b;
    bytes_t body;
    sb = new();
    t = new();
    for (int i = 0; i < 64; i++) t.payload.push_back(8'h30 + 8'(i % 10));
    t.field[0] = '{1'b1, 9, MST_FK_BIN_LE, 4, 0, 1'b0, 64'd1000000};
    t.field[1] = '{1'b1, 20, MST_FK_ASCII, 8, 2, 1'b0, 64'd99999};
    t.balance_en = 1'b1;
    t.balance_offset = 50;
    sb.tmpl[2][0] = t;
    sb.tmpl_valid[2][0] = 1'b1;
    sb.spec_mode[2] = 1'b1;
    sb.open_session(2, 32'hffff_ffc0);

    // speculative order sent good: ARM on 100, start word on 103
    b = sb_beat(sb, MST_OP_ARM, 0, 0, 1'b0, 1'b0, 100);
    b = sb_beat(sb, MST_OP_FIELD, 0, 64'd4242, 1'b0, 1'b0, 101);
    b = sb_beat(sb, MST_OP_FIELD, 1, -64'd1234, 1'b1, 1'b0, 102);
    o = new();
    o.present[0] = 1'b1;
    o.present[1] = 1'b1;
    o.value[0] = 64'd4242;
    o.value[1] = -64'd1234;
    o.seq = 32'hffff_ffc1;
    h.ack = 32'h1000;
    h.flags = 8'h18;
    h.window = 16'h4000;
    h.ip_id = 16'd7;
    h.tsval = 0;
    h.tsecr = 0;
    body = order_frame(sb.cfg[2], t, o, h);
    w = new();
    w.data = wire_frame(body);
    w.start_edge = 103;
    w.lane4 = 1'b0;
    w.status = FRAME_GOOD;
    sb.on_frame(w);
    sb_status(sb, MST_ST_SENT, 16'd0, 120);
    sb.tick(200);
    check(sb.errors == 0 && sb.order_frames == 1 && sb.snd_nxt[2] == 32'h0000_0001, "good order frame judged");

    // an abort in the payload: error end, SND.NXT unchanged
    b = sb_beat(sb, MST_OP_ARM, 0, 0, 1'b0, 1'b0, 300);
    b = sb_beat(sb, MST_OP_FIELD, 0, 64'd1, 1'b0, 1'b0, 301);
    b = sb_beat(sb, MST_OP_FIELD, 1, 64'd2, 1'b0, 1'b0, 302);
    b = sb_beat(sb, MST_OP_CTRL, 0, 0, 1'b0, 1'b1, 312);
    o.seq = 32'h0000_0001;
    h.ip_id = 16'd8;
    body = order_frame(sb.cfg[2], t, o, h);
    w = new();
    for (int i = 0; i < 80; i++) w.data.push_back(body[i]);
    w.start_edge = 303;
    w.status = FRAME_ERROR_END;
    sb.on_frame(w);
    sb_status(sb, MST_ST_ABORTED, 16'd1, 315);
    sb.tick(400);
    check(sb.errors == 0 && sb.snd_nxt[2] == 32'h0000_0001 && sb.frames_bad == 1, "aborted order frame judged");

    // a frame with a wrong byte and a wrong status are both caught
    b = sb_beat(sb, MST_OP_ARM, 0, 0, 1'b0, 1'b0, 500);
    b = sb_beat(sb, MST_OP_FIELD, 0, 64'd4242, 1'b0, 1'b0, 501);
    b = sb_beat(sb, MST_OP_FIELD, 1, -64'd1234, 1'b1, 1'b0, 502);
    o.seq = 32'h0000_0001;
    h.ip_id = 16'd9;
    body = order_frame(sb.cfg[2], t, o, h);
    body[80] ^= 8'h01;
    sb.expect_errors = 3;
    w = new();
    w.data = wire_frame(body);
    w.start_edge = 503;
    w.status = FRAME_GOOD;
    sb.on_frame(w);
    sb_status(sb, MST_ST_LATE_MISS, 16'd2, 520);
    sb.tick(600);
    check(sb.errors == 3 && sb.checksum_errors == 1, $sformatf("corrupt frame and wrong status found (%0d errors)", sb.errors));
  endtask

  initial begin
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    pcs.open_pcaps(out_dir);
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (4) @(posedge clk);
    pcs_checks();
    peer_checks();
    axi_checks();
    axil_checks();
    strat_checks();
    scoreboard_checks();
    pcs.close_pcaps();
    check(pcs.tx_protocol_errors == 0 && engine_side.tx_protocol_errors == 0, "PCS protocol errors");
    if (errors != 0) $fatal(1, "BFM selftest FAILED: %0d of %0d checks", errors, checks);
    $display("BFM selftest PASSED: %0d checks", checks);
    $finish;
  end

endmodule
