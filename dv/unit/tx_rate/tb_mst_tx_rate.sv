// Sustained transmit rate of the scheduler, builder and MAC measured at the pins.
`timescale 1ns / 1ps

module tb_mst_tx_rate;

  `include "mst_defs.vh"

  localparam integer SESSIONS = 64;
  localparam integer WATCHDOG_CYCLES = 200_000;
  localparam integer ORDER_SESSION = 5;
  localparam integer ENGINE_LATENCY = 3;  // transmit event to request bit cleared
  localparam integer MIN_PAYLOAD = 6;  // 54 header bytes without options, so a 60-byte frame
  localparam integer WARMUP_FRAMES = 20;
  localparam real TARGET_WORDS = 10.5;
  localparam integer IPG = 12;
  localparam integer DIC_MAX = 3;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.28 clk = ~clk;

  integer cycle = 0;
  integer checks = 0;
  integer errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check_eq(input string what, input longint got, input longint expected);
    checks++;
    if (got != expected) fail($sformatf("%s: got %h expected %h", what, got, expected));
  endtask

  function automatic logic [15:0] fold(input longint unsigned total);
    longint unsigned value = total;
    while (value > 64'hffff) value = (value & 64'hffff) + (value >> 16);
    return value[15:0];
  endfunction

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------

  logic [7:0] cfg_starve_limit = 8'd16;
  logic ord_pending = 0;
  logic ord_start = 0;
  logic [1:0] ord_start_tag = 0;
  logic [5:0] ord_start_session = 0;
  logic [2:0] ord_start_tmpl = 0;
  logic [8:0] ord_start_len = 0;
  logic [15:0] ord_start_psum = 0;
  logic ord_start_lane4 = 0;
  wire sch_order_ok;
  logic [511:0] eng_ctrl_req = 0;
  wire [5:0] sch_host_session;
  wire [5:0] sch_uw_session;
  wire mtx_link_ready;
  wire mtx_next_lane4;
  wire sch_prep_stb;
  wire [1:0] sch_prep_class;
  wire [5:0] sch_prep_session;
  wire [2:0] sch_prep_ctrl;
  wire sch_prep_arp_reply;
  wire sch_prep_rst_reply;
  wire sch_rsp_take;
  wire bld_rsp_done;
  wire sch_prep_cancel;
  wire sch_start;
  wire sch_start_lane4;
  wire bld_prep_idle;
  wire bld_prep_ready;
  wire bld_prep_drop;
  wire bld_free;
  wire bld_arp_reply_pending;
  wire sch_blk_valid;
  wire [5:0] sch_blk_session;
  wire bld_blk_ready;
  wire bld_tpl_rd_req;
  wire bld_tpl_rd_en;
  wire [11:0] bld_tpl_rd_addr;
  logic [255:0] tpl_rd_data = 0;
  logic tpl_read = 1'b0;
  logic [255:0] tpl_macro_row = 0;
  wire [5:0] bld_sqa_session;
  wire [31:0] sqa_snd_nxt;
  wire [5:0] bld_stb_session;
  logic [47:0] local_mac = 0;
  logic [SESSIONS*8-1:0] hop_match = 0;
  logic [383:0] arp_mac_vec = 0;
  logic [31:0] stb_local_ip = 0;
  logic [31:0] stb_peer_ip = 0;
  logic [15:0] stb_local_port = 0;
  logic [15:0] stb_peer_port = 0;
  logic [15:0] stb_ip_sum = 0;
  logic [15:0] stb_tcp_sum = 0;
  wire [5:0] bld_eng_session;
  logic [31:0] eng_rcv_nxt = 0;
  logic [15:0] eng_rcv_wnd = 0;
  logic [31:0] eng_ts_recent = 0;
  logic [31:0] eng_snd_una = 0;
  logic [31:0] eng_iss = 0;
  wire bld_seg_req;
  wire [5:0] bld_seg_session;
  wire bld_seg_kind;
  wire bld_pay_start;
  wire [10:0] bld_pay_handle;
  wire [10:0] bld_pay_len;
  wire bld_valid;
  wire [63:0] bld_data;
  wire [7:0] bld_keep;
  wire bld_first;
  wire bld_last;
  wire bld_lane4;
  wire bld_order;
  wire [1:0] bld_tag;
  wire [6:0] bld_payload_pos;
  wire [6:0] bld_csum_pos;
  wire [15:0] bld_tcp_sum;
  logic [63:0] pt_data;
  logic [15:0] pt_payload_sum = 0;
  wire bld_txe_valid;
  wire [5:0] bld_txe_session;
  wire [2:0] bld_txe_kind;
  wire [2:0] bld_txe_ctrl;
  wire [7:0] bld_txe_flags;
  wire [31:0] bld_txe_seq;
  wire [10:0] bld_txe_len;
  wire [31:0] bld_txe_ack;
  wire [15:0] bld_txe_wnd;
  wire [31:0] bld_txe_tsval;
  wire bld_txe_good;
  wire [15:0] bld_txe_psum;
  wire [63:0] m_mii_tx_data;
  wire [7:0] m_mii_tx_ctrl;
  wire mtx_sof_stb;
  wire mtx_eof_stb;
  wire mtx_eof_good;
  logic [31:0] ts_clock = 0;

  // ---------------------------------------------------------------------------
  // UNITS UNDER TEST
  // ---------------------------------------------------------------------------

  mst_tx_sched u_sched (
      .clk                  (clk),
      .rst                  (rst),
      .cfg_starve_limit     (cfg_starve_limit),
      .ord_pending          (ord_pending),
      .ord_start            (ord_start),
      .ord_busy             (64'd0),
      .ord_blocked_valid    (1'b0),
      .ord_blocked_session  (6'd0),
      .sch_order_ok         (sch_order_ok),
      .eng_ctrl_req         (eng_ctrl_req),
      .eng_retx_req         (64'd0),
      .eng_una_valid        (1'b0),
      .eng_una_session      (6'd0),
      .rtb_host_pending     (64'd0),
      .sch_host_session     (sch_host_session),
      .rtb_host_head_len    (11'd0),
      .thr_host_ok          ({64{1'b1}}),
      .sch_thr_take         (),
      .sch_thr_take_session (),
      .sch_thr_return       (),
      .sch_thr_spend        (),
      .sch_host_served      (),
      .sch_uw_session       (sch_uw_session),
      .sqa_uw_bytes         (17'h1ffff),
      .sqa_uw_idle          (1'b0),
      .mtx_link_ready       (mtx_link_ready),
      .mtx_next_lane4       (mtx_next_lane4),
      .sch_prep_stb         (sch_prep_stb),
      .sch_prep_class       (sch_prep_class),
      .sch_prep_session     (sch_prep_session),
      .sch_prep_ctrl        (sch_prep_ctrl),
      .sch_prep_arp_reply   (sch_prep_arp_reply),
      .sch_prep_rst_reply   (sch_prep_rst_reply),
      .sch_prep_cancel      (sch_prep_cancel),
      .sch_start            (sch_start),
      .sch_start_lane4      (sch_start_lane4),
      .bld_prep_idle        (bld_prep_idle),
      .bld_prep_ready       (bld_prep_ready),
      .bld_prep_drop        (bld_prep_drop),
      .bld_free             (bld_free),
      .bld_arp_reply_pending(bld_arp_reply_pending),
      .rsp_pending          (1'b0),
      .sch_rsp_take         (sch_rsp_take),
      .sch_blk_valid        (sch_blk_valid),
      .sch_blk_session      (sch_blk_session),
      .bld_blk_ready        (bld_blk_ready),
      .bld_txe_valid        (bld_txe_valid),
      .bld_txe_session      (bld_txe_session),
      .bld_txe_kind         (bld_txe_kind),
      .bld_txe_ctrl         (bld_txe_ctrl)
  );

  mst_frame_builder u_builder (
      .clk                  (clk),
      .rst                  (rst),
      .ts_clock             (ts_clock),
      .ord_start            (ord_start),
      .ord_start_tag        (ord_start_tag),
      .ord_start_session    (ord_start_session),
      .ord_start_tmpl       (ord_start_tmpl),
      .ord_start_len        (ord_start_len),
      .ord_start_psum       (ord_start_psum),
      .ord_start_lane4      (ord_start_lane4),
      .sch_prep_stb         (sch_prep_stb),
      .sch_prep_class       (sch_prep_class),
      .sch_prep_session     (sch_prep_session),
      .sch_prep_ctrl        (sch_prep_ctrl),
      .sch_prep_arp_reply   (sch_prep_arp_reply),
      .sch_prep_rst_reply   (sch_prep_rst_reply),
      .sch_prep_cancel      (sch_prep_cancel),
      .sch_start            (sch_start),
      .sch_start_lane4      (sch_start_lane4),
      .bld_prep_idle        (bld_prep_idle),
      .bld_prep_ready       (bld_prep_ready),
      .bld_prep_drop        (bld_prep_drop),
      .bld_free             (bld_free),
      .bld_arp_reply_pending(bld_arp_reply_pending),
      .sch_blk_valid        (sch_blk_valid),
      .sch_blk_session      (sch_blk_session),
      .bld_blk_ready        (bld_blk_ready),
      .bld_tpl_rd_req       (bld_tpl_rd_req),
      .bld_tpl_rd_en        (bld_tpl_rd_en),
      .bld_tpl_rd_addr      (bld_tpl_rd_addr),
      .tpl_rd_data          (tpl_rd_data),
      .bld_sqa_session      (bld_sqa_session),
      .sqa_snd_nxt          (sqa_snd_nxt),
      .cfg_local_mac        (local_mac),
      .stb_vlan_on_vec      (64'd0),
      .stb_vlan_tci_vec     (1024'd0),
      .stb_hop_match        (hop_match),
      .stb_arp_valid        (8'hff),
      .stb_arp_mac          (arp_mac_vec),
      .eng_ts_on_vec        (64'd0),
      .bld_stb_session      (bld_stb_session),
      .stb_local_ip         (stb_local_ip),
      .stb_peer_ip          (stb_peer_ip),
      .stb_local_port       (stb_local_port),
      .stb_peer_port        (stb_peer_port),
      .stb_ip_sum           (stb_ip_sum),
      .stb_tcp_sum          (stb_tcp_sum),
      .stb_mss              (16'd1460),
      .stb_wscale           (4'd7),
      .stb_ts_offer         (1'b0),
      .bld_eng_session      (bld_eng_session),
      .eng_rcv_nxt          (eng_rcv_nxt),
      .eng_rcv_wnd          (eng_rcv_wnd),
      .eng_ts_recent        (eng_ts_recent),
      .eng_ts_on            (1'b0),
      .eng_snd_una          (eng_snd_una),
      .eng_state            (MST_STATE_ESTABLISHED),
      .eng_iss              (eng_iss),
      .eng_mss              (16'd1460),
      .eng_snd_wscale_ok    (1'b1),
      .eng_rst_reply        (1'b0),
      .eng_rst_ack_form     (1'b0),
      .eng_rst_seq          (32'd0),
      .bld_seg_req          (bld_seg_req),
      .bld_seg_session      (bld_seg_session),
      .bld_seg_kind         (bld_seg_kind),
      .rtb_seg_ack          (1'b0),
      .rtb_seg_found        (1'b0),
      .rtb_seg_seq          (32'd0),
      .rtb_seg_len          (11'd0),
      .rtb_seg_psum         (16'd0),
      .rtb_seg_flags        (8'd0),
      .rtb_seg_handle       (11'd0),
      .bld_seg_start        (),
      .bld_seg_cancel       (),
      .bld_pay_start        (bld_pay_start),
      .bld_pay_handle       (bld_pay_handle),
      .bld_pay_len          (bld_pay_len),
      .rtb_pay_valid        (1'b0),
      .rtb_pay_data         (64'd0),
      .rtb_pay_last         (1'b0),
      .rsp_mac              (48'd0),
      .rsp_vlan             (1'b0),
      .rsp_tci              (16'd0),
      .rsp_ip               (32'd0),
      .rsp_peer_port        (16'd0),
      .rsp_local_port       (16'd0),
      .rsp_seq              (32'd0),
      .rsp_ack              (32'd0),
      .rsp_flags            (8'd0),
      .rsp_ip_sum           (16'd0),
      .rsp_tcp_sum          (16'd0),
      .bld_rsp_done         (bld_rsp_done),
      .prs_arp_req_valid    (1'b0),
      .prs_arp_req_session  (6'd0),
      .prs_arp_req_ip       (32'd0),
      .prs_arp_req_mac      (48'd0),
      .bld_valid            (bld_valid),
      .bld_data             (bld_data),
      .bld_keep             (bld_keep),
      .bld_first            (bld_first),
      .bld_last             (bld_last),
      .bld_lane4            (bld_lane4),
      .bld_order            (bld_order),
      .bld_tag              (bld_tag),
      .bld_payload_pos      (bld_payload_pos),
      .bld_csum_pos         (bld_csum_pos),
      .bld_tcp_sum          (bld_tcp_sum),
      .pt_valid             (bld_valid),
      .pt_last              (bld_last),
      .pt_abort             (1'b0),
      .pt_payload_sum       (pt_payload_sum),
      .bld_txe_valid        (bld_txe_valid),
      .bld_txe_session      (bld_txe_session),
      .bld_txe_kind         (bld_txe_kind),
      .bld_txe_ctrl         (bld_txe_ctrl),
      .bld_txe_flags        (bld_txe_flags),
      .bld_txe_seq          (bld_txe_seq),
      .bld_txe_len          (bld_txe_len),
      .bld_txe_ack          (bld_txe_ack),
      .bld_txe_wnd          (bld_txe_wnd),
      .bld_txe_tsval        (bld_txe_tsval),
      .bld_txe_good         (bld_txe_good),
      .bld_txe_psum         (bld_txe_psum)
  );

  mst_mac_tx u_mac (
      .clk           (clk),
      .rst           (rst),
      .s_tx_valid    (bld_valid),
      .s_tx_data     (pt_data),
      .s_tx_keep     (bld_keep),
      .s_tx_first    (bld_first),
      .s_tx_last     (bld_last),
      .s_tx_lane4    (bld_lane4),
      .s_tx_abort    (1'b0),
      .m_mii_tx_data (m_mii_tx_data),
      .m_mii_tx_ctrl (m_mii_tx_ctrl),
      .mtx_link_ready(mtx_link_ready),
      .mtx_next_lane4(mtx_next_lane4),
      .mtx_sof_stb   (mtx_sof_stb),
      .mtx_eof_stb   (mtx_eof_stb),
      .mtx_eof_good  (mtx_eof_good)
  );

  // ---------------------------------------------------------------------------
  // PATCH STAGE
  // ---------------------------------------------------------------------------

  // Passes words through in the same cycle and only places the TCP checksum of order frames,
  // which has no late field here.
  logic [6:0] patch_word;
  logic [6:0] patch_csum_pos;

  always @(posedge clk) begin
    if (rst) begin
      patch_word <= 0;
    end else if (bld_valid) begin
      patch_word <= bld_first ? 7'd1 : patch_word + 7'd1;
      if (bld_first) begin
        patch_csum_pos <= bld_csum_pos;
        if (bld_order) pt_payload_sum <= ord_start_psum;
      end
    end
  end

  always @(*) begin
    automatic logic [ 6:0] word = bld_first ? 7'd0 : patch_word;
    automatic logic [ 6:0] csum_pos = bld_first ? bld_csum_pos : patch_csum_pos;
    automatic logic [15:0] csum = ~bld_tcp_sum;
    pt_data = bld_data;
    if (bld_valid && bld_order) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * word + lane == csum_pos) pt_data[8*lane+:8] = csum[15:8];
        if (8 * word + lane == csum_pos + 1) pt_data[8*lane+:8] = csum[7:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SESSION, ENGINE, SEQUENCE AND TEMPLATE MODELS
  // ---------------------------------------------------------------------------

  // session s resolves to ARP entry s mod 8, and the local MAC is one for all
  logic [47:0] arp_mac[8];
  logic [31:0] cfg_local_ip[SESSIONS];
  logic [31:0] cfg_peer_ip[SESSIONS];
  logic [15:0] cfg_local_port[SESSIONS];
  logic [15:0] cfg_peer_port[SESSIONS];
  logic [31:0] st_rcv_nxt[SESSIONS];
  logic [15:0] st_rcv_wnd[SESSIONS];
  logic [31:0] st_snd_nxt[SESSIONS];
  byte unsigned tpl_bytes[MST_TMPLS][MST_PAYLOAD_MAX];
  int tpl_len[MST_TMPLS];

  initial begin
    local_mac = {$urandom, $urandom};
    for (int e = 0; e < 8; e++) begin
      arp_mac[e] = {$urandom, $urandom};
      arp_mac_vec[48*e+:48] = arp_mac[e];
    end
    for (int s = 0; s < SESSIONS; s++) begin
      hop_match[8*s+:8] = 8'd1 << (s % 8);
      cfg_local_ip[s]   = $urandom;
      cfg_peer_ip[s]    = $urandom;
      cfg_local_port[s] = $urandom;
      cfg_peer_port[s]  = $urandom;
      st_rcv_nxt[s]     = $urandom;
      st_rcv_wnd[s]     = $urandom;
      st_snd_nxt[s]     = $urandom;
    end
    for (int t = 0; t < MST_TMPLS; t++) begin
      for (int i = 0; i < MST_PAYLOAD_MAX; i++) tpl_bytes[t][i] = $urandom;
    end
  end

  assign sqa_snd_nxt = st_snd_nxt[bld_sqa_session];

  always @(posedge clk) begin
    stb_local_ip <= cfg_local_ip[bld_stb_session];
    stb_peer_ip <= cfg_peer_ip[bld_stb_session];
    stb_local_port <= cfg_local_port[bld_stb_session];
    stb_peer_port <= cfg_peer_port[bld_stb_session];
    stb_ip_sum <= fold(
        longint'(16'h4500) + 16'h4000 + 16'h4006 +
                       cfg_local_ip[bld_stb_session][31:16] + cfg_local_ip[bld_stb_session][15:0] +
                       cfg_peer_ip[bld_stb_session][31:16] + cfg_peer_ip[bld_stb_session][15:0]
    );
    stb_tcp_sum <= fold(
        longint'(cfg_local_ip[bld_stb_session][31:16]) +
                        cfg_local_ip[bld_stb_session][15:0] + cfg_peer_ip[bld_stb_session][31:16] +
                        cfg_peer_ip[bld_stb_session][15:0] + 16'd6 +
                        cfg_local_port[bld_stb_session] + cfg_peer_port[bld_stb_session]
    );
    eng_rcv_nxt <= st_rcv_nxt[bld_eng_session];
    eng_rcv_wnd <= st_rcv_wnd[bld_eng_session];
    // template store: the macro on the read edge, its row register on the next one
    tpl_read <= bld_tpl_rd_en;
    if (bld_tpl_rd_en) begin
      for (int i = 0; i < 32; i++) begin
        tpl_macro_row[8*i+:8] <= tpl_bytes[bld_tpl_rd_addr[5:3]][32*bld_tpl_rd_addr[2:0]+i];
      end
    end
    if (tpl_read) tpl_rd_data <= tpl_macro_row;
    ts_clock <= ts_clock + 1;
  end

  // SND.NXT moves on the good event of an order, as sequence accounting does.
  always @(posedge clk) begin
    if (!rst && bld_txe_valid && bld_txe_good && bld_txe_kind == MST_TXE_ORDER) begin
      st_snd_nxt[bld_txe_session] <= bld_txe_seq + bld_txe_len;
    end
  end

  // ---------------------------------------------------------------------------
  // ORDER CONTROL STAND-IN
  // ---------------------------------------------------------------------------

  // ord_start is registered from sch_order_ok of the cycle before, never comes twice in a row,
  // and carries the lane that the MAC showed in that cycle.
  int orders_left = 0;

  always @(posedge clk) begin
    if (rst) begin
      ord_start   <= 0;
      ord_pending <= 0;
    end else begin
      automatic int tmpl = $urandom_range(0, MST_TMPLS - 1);
      automatic longint unsigned total = 0;
      for (int i = 0; i < tpl_len[tmpl]; i += 2) begin
        total += {tpl_bytes[tmpl][i], (i + 1 < tpl_len[tmpl]) ? tpl_bytes[tmpl][i+1] : 8'd0};
      end
      ord_pending <= orders_left > 0;
      ord_start   <= 0;
      if (sch_order_ok && orders_left > 0 && !ord_start) begin
        ord_start         <= 1;
        ord_start_tag     <= ord_start_tag + 2'd1;
        ord_start_session <= ORDER_SESSION;
        ord_start_tmpl    <= tmpl;
        ord_start_len     <= tpl_len[tmpl];
        ord_start_psum    <= fold(total);
        ord_start_lane4   <= mtx_next_lane4;
        orders_left--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SESSION ENGINE STAND-IN
  // ---------------------------------------------------------------------------

  // Pure ACK requests on other sessions, cleared a few cycles after their good event.
  bit ctrl_on = 0;
  int clear_due_q[$];
  int clear_session_q[$];

  always @(posedge clk) begin
    if (rst) begin
      clear_due_q.delete();
      clear_session_q.delete();
    end else begin
      if (bld_txe_valid && bld_txe_good && bld_txe_kind == MST_TXE_CTRL) begin
        clear_due_q.push_back(cycle + ENGINE_LATENCY);
        clear_session_q.push_back(bld_txe_session);
      end
      while (clear_due_q.size() > 0 && clear_due_q[0] <= cycle) begin
        void'(clear_due_q.pop_front());
        eng_ctrl_req[clear_session_q.pop_front()*8+MST_CTRL_ACK] = 0;
      end
      if (ctrl_on && $urandom_range(0, 7) == 0) begin
        eng_ctrl_req[$urandom_range(10, 20)*8+MST_CTRL_ACK] = 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EXPECTED FRAMES
  // ---------------------------------------------------------------------------

  typedef struct {
    bit order;
    int session;
    int tmpl;
    int len;
    logic [31:0] seq;
  } expect_t;

  expect_t expected_q[$];
  int control_frames = 0;
  logic [31:0] order_seq;  // SEQ of the next order, kept apart from the SND.NXT model

  always @(posedge clk) begin
    if (!rst && (ord_start || sch_start)) begin
      expect_t e;
      e.order = ord_start;
      e.session = ord_start ? ord_start_session : u_sched.prep_session_reg;
      e.tmpl = ord_start_tmpl;
      e.len = ord_start ? ord_start_len : 0;
      e.seq = ord_start ? order_seq : st_snd_nxt[e.session];
      if (ord_start) order_seq = order_seq + ord_start_len;
      expected_q.push_back(e);
    end
  end

  // ---------------------------------------------------------------------------
  // WIRE MONITOR
  // ---------------------------------------------------------------------------

  bit [31:0] crc_table[256];

  initial begin
    for (int i = 0; i < 256; i++) begin
      automatic bit [31:0] value = i;
      for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hedb88320 : value >> 1;
      crc_table[i] = value;
    end
  end

  function automatic bit [31:0] crc32(ref byte unsigned bytes[$], input int count);
    bit [31:0] value = 32'hffffffff;
    for (int i = 0; i < count; i++) value = crc_table[(value^bytes[i])&8'hff] ^ (value >> 8);
    return ~value;
  endfunction

  function automatic logic [15:0] sum_bytes(ref byte unsigned q[$], input int from, input int count,
                                            input longint unsigned start);
    longint unsigned total = start;
    for (int i = 0; i < count; i += 2) begin
      total += {q[from+i], (i + 1 < count) ? q[from+i+1] : 8'd0};
    end
    return fold(total);
  endfunction

  function automatic longint unsigned field(ref byte unsigned q[$], input int from,
                                            input int count);
    longint unsigned value = 0;
    for (int i = 0; i < count; i++) value = (value << 8) | q[from+i];
    return value;
  endfunction

  // Checks one frame from the first byte after the SFD up to the FCS.
  task automatic check_frame(ref byte unsigned q[$]);
    expect_t e;
    int s;
    int data_bytes;
    int tcp_len;
    longint unsigned pseudo;
    bit [31:0] fcs;
    if (expected_q.size() == 0) begin
      fail("frame on the wire with nothing started");
      return;
    end
    e = expected_q.pop_front();
    s = e.session;
    if (!e.order) control_frames++;
    data_bytes = (54 + e.len < MST_MIN_FRAME) ? MST_MIN_FRAME : 54 + e.len;
    check_eq("frame length with FCS", q.size(), data_bytes + 4);
    if (q.size() != data_bytes + 4) return;
    fcs = crc32(q, data_bytes);
    check_eq("FCS", field(q, data_bytes, 4), {fcs[7:0], fcs[15:8], fcs[23:16], fcs[31:24]});
    check_eq("destination MAC", field(q, 0, 6), arp_mac[s%8]);
    check_eq("source MAC", field(q, 6, 6), local_mac);
    check_eq("ethertype", field(q, 12, 2), 16'h0800);
    check_eq("IPv4 total length", field(q, 16, 2), 40 + e.len);
    check_eq("IPv4 header sum", sum_bytes(q, 14, 20, 0), 16'hffff);
    check_eq("source address", field(q, 26, 4), cfg_local_ip[s]);
    check_eq("destination address", field(q, 30, 4), cfg_peer_ip[s]);
    check_eq("source port", field(q, 34, 2), cfg_local_port[s]);
    check_eq("destination port", field(q, 36, 2), cfg_peer_port[s]);
    check_eq("SEQ", field(q, 38, 4), e.seq);
    check_eq("ACK", field(q, 42, 4), st_rcv_nxt[s]);
    check_eq("flags", q[47], e.order ? 8'h18 : 8'h10);
    tcp_len = 20 + e.len;
    pseudo = longint'(cfg_local_ip[s][31:16]) + cfg_local_ip[s][15:0] + cfg_peer_ip[s][31:16] +
        cfg_peer_ip[s][15:0] + 6 + tcp_len;
    check_eq("TCP segment sum", sum_bytes(q, 34, tcp_len, pseudo), 16'hffff);
    for (int i = 0; i < e.len; i++) check_eq("payload byte", q[54+i], tpl_bytes[e.tmpl][i]);
    for (int i = 54 + e.len; i < data_bytes; i++) check_eq("pad byte", q[i], 0);
  endtask

  typedef enum {
    MON_IDLE,
    MON_FRAME
  } mon_state_t;

  mon_state_t mon_state = MON_IDLE;
  byte unsigned mon_bytes[$];
  int mon_gap;
  bit mon_seen_frame = 0;
  int frames_seen = 0;
  int frames_good = 0;

  // measurement window, from the start word of frame WARMUP_FRAMES on
  bit measuring = 0;
  int window_frames;
  int window_first_cycle;
  int window_last_cycle;
  int window_first_lane;
  int window_last_lane;
  longint window_bytes;  // preamble, frame with FCS and 12 gap bytes of every frame but the last
  int window_deficit;  // running sum of 12 minus the gap in bytes
  int deficit_min;
  int deficit_max;
  int gap_min;
  int gap_max;
  int frame_wire_bytes;  // preamble, frame and FCS of the frame on the wire

  always @(posedge clk) begin
    if (rst) begin
      mon_state = MON_IDLE;
      mon_seen_frame = 0;
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        automatic byte unsigned value = m_mii_tx_data[8*lane+:8];
        automatic bit is_ctrl = m_mii_tx_ctrl[lane];
        case (mon_state)
          MON_IDLE: begin
            if (is_ctrl && value == MST_MII_START) begin
              if (lane != 0 && lane != 4) fail($sformatf("/S/ in lane %0d", lane));
              if (mon_seen_frame && measuring) begin
                checks++;
                if (mon_gap < IPG - DIC_MAX || mon_gap > IPG + DIC_MAX)
                  fail($sformatf("gap of %0d bytes, outside the deficit idle count", mon_gap));
                // The deficit count keeps the running sum of 12 minus the gap in a band of 3 bytes.
                window_deficit += IPG - mon_gap;
                if (window_deficit < deficit_min) deficit_min = window_deficit;
                if (window_deficit > deficit_max) deficit_max = window_deficit;
                if (deficit_max - deficit_min > DIC_MAX)
                  fail($sformatf("idle deficit spread of %0d bytes", deficit_max - deficit_min));
                if (mon_gap < gap_min) gap_min = mon_gap;
                if (mon_gap > gap_max) gap_max = mon_gap;
                window_bytes += frame_wire_bytes + IPG;
                window_frames++;
                window_last_cycle = cycle;
                window_last_lane  = lane;
              end
              frames_seen++;
              if (frames_seen == WARMUP_FRAMES && !measuring) begin
                measuring = 1;
                window_frames = 1;
                window_first_cycle = cycle;
                window_last_cycle = cycle;
                window_first_lane = lane;
                window_last_lane = lane;
                window_bytes = 0;
                window_deficit = 0;
                deficit_min = 0;
                deficit_max = 0;
                gap_min = 1000;
                gap_max = 0;
              end
              mon_state = MON_FRAME;
              mon_bytes.delete();
            end else begin
              if (!is_ctrl || value != MST_MII_IDLE) fail("non-idle character between frames");
              mon_gap++;
            end
          end
          default: begin
            if (!is_ctrl) begin
              mon_bytes.push_back(value);
            end else if (value == MST_MII_TERM) begin
              automatic byte unsigned frame[$];
              checks++;
              for (int i = 0; i < 6; i++) begin
                if (mon_bytes[i] != MST_PREAMBLE) fail("preamble byte");
              end
              if (mon_bytes[6] != MST_SFD) fail("start frame delimiter");
              for (int i = 7; i < mon_bytes.size(); i++) frame.push_back(mon_bytes[i]);
              frame_wire_bytes = mon_bytes.size() + 1;
              check_frame(frame);
              frames_good++;
              mon_state = MON_IDLE;
              mon_seen_frame = 1;
              mon_gap = 1;
            end else begin
              fail($sformatf("control character %h inside a frame", value));
            end
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RUNS
  // ---------------------------------------------------------------------------

  task automatic run_stream(input string name, input int orders, input bit mixed);
    real measured;
    real ideal;
    int  cycles;
    int  frames_before = frames_good;
    int  control_before = control_frames;
    for (int t = 0; t < MST_TMPLS; t++) begin
      tpl_len[t] = mixed ? (($urandom_range(0, 3) == 0) ? $urandom_range(0, MST_PAYLOAD_MAX) :
                            $urandom_range(0, 40)) : MIN_PAYLOAD;
    end
    order_seq = st_snd_nxt[ORDER_SESSION];
    frames_seen = 0;
    measuring = 0;
    ctrl_on = 1;
    orders_left = orders;
    // the window closes before the stream runs dry
    while (orders_left > WARMUP_FRAMES) @(posedge clk);
    measuring = 0;
    ctrl_on   = 0;
    while (orders_left > 0 || eng_ctrl_req != 0 || expected_q.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);

    // time from the first to the last start character, in words
    cycles = window_last_cycle - window_first_cycle;
    measured = (cycles + (window_last_lane - window_first_lane) / 8.0) / (window_frames - 1);
    ideal = real'(window_bytes) / 8.0 / (window_frames - 1);
    $display("%s: %0d frames on the wire (%0d control), %0d in the window, gaps %0d to %0d bytes",
             name, frames_good - frames_before, control_frames - control_before, window_frames,
             gap_min, gap_max);
    checks++;
    if (control_frames == control_before) fail($sformatf("%s: no control frame", name));
    if (mixed) begin
      $display("%s: measured %0.3f words per frame, wire time of these frames %0.3f", name,
               measured, ideal);
    end else begin
      $display("%s: measured %0.3f words per frame, target %0.1f", name, measured, TARGET_WORDS);
      check_eq("frame wire time", ideal * 8, TARGET_WORDS * 8);
    end
    // Every start must take the first slot: the deficit count leaves at most 3 bytes over all.
    checks++;
    if (measured * 8 > ideal * 8 + real'(DIC_MAX) / (window_frames - 1) || measured < ideal - 1.0)
      fail($sformatf("%s: %0.4f words per frame against %0.4f", name, measured, ideal));
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst <= 0;
    // the builder scans the session table once before its first frame
    repeat (100) @(posedge clk);
    run_stream("64-byte orders", 3000, 0);
    run_stream("mixed lengths", 1500, 1);

    // reset in mid-stream, then the rate again
    orders_left = 200;
    ctrl_on = 1;
    repeat ($urandom_range(300, 600)) @(posedge clk);
    rst <= 1;
    orders_left = 0;
    ctrl_on = 0;
    eng_ctrl_req = 0;
    repeat (3) @(posedge clk);
    expected_q.delete();
    rst <= 0;
    repeat (100) @(posedge clk);
    run_stream("64-byte orders after reset", 1000, 0);

    if (errors == 0) $display("PASS tb_mst_tx_rate: %0d checks, %0d frames", checks, frames_good);
    else $fatal(1, "FAIL tb_mst_tx_rate: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
