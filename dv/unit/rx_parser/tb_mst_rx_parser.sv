`timescale 1ns / 1ps

module tb_mst_rx_parser;

  localparam real CLK_HALF = 1.28;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam logic [47:0] LOCAL_MAC = 48'h02_1a_2b_3c_4d_5e;
  localparam logic [31:0] LOCAL_IP = 32'h0a_14_1e_28;
  localparam int SESSIONS = 64;
  localparam int RANDOM_FRAMES = 10000;

  // VERDICTS
  typedef enum int {
    V_BAD,
    V_DMAC,
    V_ETYPE,
    V_ARP_REPLY,
    V_ARP_REQUEST,
    V_ARP_OTHER,
    V_IP_HDR,
    V_IP_CSUM,
    V_FRAG,
    V_PROTO,
    V_IP_DST,
    V_TCP_HDR,
    V_TCP_CSUM,
    V_NO_SESSION,
    V_VLAN,
    V_CLOSED,
    V_FIFO_FULL,
    V_SUM_FULL,
    V_ACCEPTED,
    V_RUNT
  } verdict_t;
  localparam int VERDICTS = 19;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #(CLK_HALF) clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // DUT
  logic mrx_valid = 1'b0;
  logic [63:0] mrx_data = '0;
  logic [7:0] mrx_keep = '0;
  logic mrx_first = 1'b0;
  logic mrx_last = 1'b0;
  logic mrx_bad = 1'b0;

  logic cam_wr_valid = 1'b0;
  logic [5:0] cam_wr_index = '0;
  logic cam_wr_valid_bit = 1'b0;
  logic [31:0] cam_wr_peer_ip = '0;
  logic [15:0] cam_wr_peer_port = '0;
  logic [15:0] cam_wr_local_port = '0;
  logic [11:0] cam_wr_vlan_id = '0;
  logic [63:0] eng_closed = '0;

  logic prs_rsp_valid;
  logic [47:0] prs_rsp_mac;
  logic prs_rsp_vlan;
  logic [15:0] prs_rsp_tci;
  logic [31:0] prs_rsp_ip;
  logic [15:0] prs_rsp_peer_port;
  logic [15:0] prs_rsp_local_port;
  logic [31:0] prs_rsp_seq;
  logic [31:0] prs_rsp_ack;
  logic [7:0] prs_rsp_flags;
  logic [10:0] prs_rsp_len;

  logic prs_arp_valid;
  logic [31:0] prs_arp_ip;
  logic [47:0] prs_arp_mac;
  logic prs_arp_req_valid;
  logic [31:0] prs_arp_req_ip;
  logic [47:0] prs_arp_req_mac;

  logic prs_sum_valid;
  logic prs_sum_ready = 1'b1;
  logic [5:0] prs_sum_session;
  logic [31:0] prs_sum_seq;
  logic [31:0] prs_sum_ack;
  logic [7:0] prs_sum_flags;
  logic [15:0] prs_sum_wnd;
  logic [10:0] prs_sum_len;
  logic prs_sum_mss_valid;
  logic [15:0] prs_sum_mss;
  logic prs_sum_ws_valid;
  logic [3:0] prs_sum_ws;
  logic prs_sum_ts_valid;
  logic [31:0] prs_sum_tsval;
  logic [31:0] prs_sum_tsecr;
  logic [5:0] prs_sum_handle;

  logic prs_rxf_wr_valid;
  logic [6:0] prs_rxf_wr_offset;
  logic [255:0] prs_rxf_wr_data;
  logic [9:0] rxf_free_rows;
  logic prs_rxf_alloc_valid;
  logic [6:0] prs_rxf_alloc_rows;
  logic rxf_slot_free;
  logic [4:0] rxf_alloc_slot;
  logic prs_rxf_pub_valid;
  logic [4:0] prs_rxf_pub_slot;
  logic prs_rxf_pub_keep;
  logic [5:0] prs_rxf_pub_session;

  logic eng_rxc_valid = 1'b0;
  logic [5:0] eng_rxc_handle = '0;
  logic eng_rxc_commit = 1'b0;
  logic [10:0] eng_rxc_trim_front = '0;
  logic [10:0] eng_rxc_len = '0;
  logic [31:0] eng_rxc_seq = '0;

  logic rxf_c2h_valid;
  logic rxf_c2h_ready = 1'b1;
  logic [127:0] rxf_c2h_data;
  logic [15:0] rxf_c2h_keep;
  logic rxf_c2h_last;
  logic [5:0] rxf_c2h_session;
  logic [10:0] rxf_c2h_len;
  logic [31:0] rxf_c2h_seq;
  logic rxf_release = 1'b0;

  // The DMA answers every header on the edge after the entry's last beat.
  always @(posedge clk) rxf_release <= !rst && rxf_c2h_valid && rxf_c2h_ready && rxf_c2h_last;

  logic [31:0] counts[VERDICTS+2];

  mst_rx_parser u_dut (
      .clk                  (clk),
      .rst                  (rst),
      .mrx_valid            (mrx_valid),
      .mrx_data             (mrx_data),
      .mrx_keep             (mrx_keep),
      .mrx_first            (mrx_first),
      .mrx_last             (mrx_last),
      .mrx_bad              (mrx_bad),
      .cfg_local_mac        (LOCAL_MAC),
      .cfg_local_ip         (LOCAL_IP),
      .stb_cam_wr_valid     (cam_wr_valid),
      .stb_cam_wr_index     (cam_wr_index),
      .stb_cam_wr_valid_bit (cam_wr_valid_bit),
      .stb_cam_wr_peer_ip   (cam_wr_peer_ip),
      .stb_cam_wr_peer_port (cam_wr_peer_port),
      .stb_cam_wr_local_port(cam_wr_local_port),
      .stb_cam_wr_vlan_id   (cam_wr_vlan_id),
      .eng_closed           (eng_closed),
      .prs_rsp_valid        (prs_rsp_valid),
      .prs_rsp_mac          (prs_rsp_mac),
      .prs_rsp_vlan         (prs_rsp_vlan),
      .prs_rsp_tci          (prs_rsp_tci),
      .prs_rsp_ip           (prs_rsp_ip),
      .prs_rsp_peer_port    (prs_rsp_peer_port),
      .prs_rsp_local_port   (prs_rsp_local_port),
      .prs_rsp_seq          (prs_rsp_seq),
      .prs_rsp_ack          (prs_rsp_ack),
      .prs_rsp_flags        (prs_rsp_flags),
      .prs_rsp_len          (prs_rsp_len),
      .prs_arp_valid        (prs_arp_valid),
      .prs_arp_ip           (prs_arp_ip),
      .prs_arp_mac          (prs_arp_mac),
      .prs_arp_req_valid    (prs_arp_req_valid),
      .prs_arp_req_ip       (prs_arp_req_ip),
      .prs_arp_req_mac      (prs_arp_req_mac),
      .prs_sum_valid        (prs_sum_valid),
      .prs_sum_ready        (prs_sum_ready),
      .prs_sum_session      (prs_sum_session),
      .prs_sum_seq          (prs_sum_seq),
      .prs_sum_ack          (prs_sum_ack),
      .prs_sum_flags        (prs_sum_flags),
      .prs_sum_wnd          (prs_sum_wnd),
      .prs_sum_len          (prs_sum_len),
      .prs_sum_mss_valid    (prs_sum_mss_valid),
      .prs_sum_mss          (prs_sum_mss),
      .prs_sum_ws_valid     (prs_sum_ws_valid),
      .prs_sum_ws           (prs_sum_ws),
      .prs_sum_ts_valid     (prs_sum_ts_valid),
      .prs_sum_tsval        (prs_sum_tsval),
      .prs_sum_tsecr        (prs_sum_tsecr),
      .prs_sum_handle       (prs_sum_handle),
      .prs_rxf_wr_valid     (prs_rxf_wr_valid),
      .prs_rxf_wr_offset    (prs_rxf_wr_offset),
      .prs_rxf_wr_data      (prs_rxf_wr_data),
      .rxf_free_rows        (rxf_free_rows),
      .prs_rxf_alloc_valid  (prs_rxf_alloc_valid),
      .prs_rxf_alloc_rows   (prs_rxf_alloc_rows),
      .rxf_slot_free        (rxf_slot_free),
      .rxf_alloc_slot       (rxf_alloc_slot),
      .prs_rxf_pub_valid    (prs_rxf_pub_valid),
      .prs_rxf_pub_slot     (prs_rxf_pub_slot),
      .prs_rxf_pub_keep     (prs_rxf_pub_keep),
      .prs_rxf_pub_session  (prs_rxf_pub_session),
      .prs_cnt_frames       (counts[VERDICTS]),
      .prs_cnt_runt         (counts[VERDICTS+1]),
      .prs_cnt_bad          (counts[V_BAD]),
      .prs_cnt_dmac         (counts[V_DMAC]),
      .prs_cnt_etype        (counts[V_ETYPE]),
      .prs_cnt_arp_reply    (counts[V_ARP_REPLY]),
      .prs_cnt_arp_request  (counts[V_ARP_REQUEST]),
      .prs_cnt_arp_other    (counts[V_ARP_OTHER]),
      .prs_cnt_ip_hdr       (counts[V_IP_HDR]),
      .prs_cnt_ip_csum      (counts[V_IP_CSUM]),
      .prs_cnt_frag         (counts[V_FRAG]),
      .prs_cnt_proto        (counts[V_PROTO]),
      .prs_cnt_ip_dst       (counts[V_IP_DST]),
      .prs_cnt_tcp_hdr      (counts[V_TCP_HDR]),
      .prs_cnt_tcp_csum     (counts[V_TCP_CSUM]),
      .prs_cnt_no_session   (counts[V_NO_SESSION]),
      .prs_cnt_vlan         (counts[V_VLAN]),
      .prs_cnt_closed       (counts[V_CLOSED]),
      .prs_cnt_fifo_full    (counts[V_FIFO_FULL]),
      .prs_cnt_sum_full     (counts[V_SUM_FULL]),
      .prs_cnt_accepted     (counts[V_ACCEPTED])
  );

  mst_rx_fifo u_fifo (
      .clk                (clk),
      .rst                (rst),
      .rst_bus            (1'b0),
      .prs_rxf_wr_valid   (prs_rxf_wr_valid),
      .prs_rxf_wr_offset  (prs_rxf_wr_offset),
      .prs_rxf_wr_data    (prs_rxf_wr_data),
      .rxf_free_rows      (rxf_free_rows),
      .prs_rxf_alloc_valid(prs_rxf_alloc_valid),
      .prs_rxf_alloc_rows (prs_rxf_alloc_rows),
      .rxf_slot_free      (rxf_slot_free),
      .rxf_alloc_slot     (rxf_alloc_slot),
      .prs_rxf_pub_valid  (prs_rxf_pub_valid),
      .prs_rxf_pub_slot   (prs_rxf_pub_slot),
      .prs_rxf_pub_keep   (prs_rxf_pub_keep),
      .prs_rxf_pub_session(prs_rxf_pub_session),
      .eng_rxc_valid      (eng_rxc_valid),
      .eng_rxc_handle     (eng_rxc_handle),
      .eng_rxc_commit     (eng_rxc_commit),
      .eng_rxc_trim_front (eng_rxc_trim_front),
      .eng_rxc_len        (eng_rxc_len),
      .eng_rxc_seq        (eng_rxc_seq),
      .rxf_c2h_valid      (rxf_c2h_valid),
      .rxf_c2h_ready      (rxf_c2h_ready),
      .rxf_c2h_data       (rxf_c2h_data),
      .rxf_c2h_keep       (rxf_c2h_keep),
      .rxf_c2h_last       (rxf_c2h_last),
      .rxf_c2h_session    (rxf_c2h_session),
      .rxf_c2h_len        (rxf_c2h_len),
      .rxf_c2h_seq        (rxf_c2h_seq),
      .dma_rxf_release    (rxf_release)
  );

  // BOOKKEEPING
  int checks = 0;
  int errors = 0;
  int sent_frames = 0;
  int sent_runts = 0;
  int verdict_seen[VERDICTS];
  int latency_min = 1 << 30;
  int latency_max = 0;
  int verdict_latency_max = 0;
  bit allow_full = 1'b0;
  bit measure_latency = 1'b1;
  int c2h_stall_percent = 0;
  int word_gap_percent = 0;
  bit engine_commit_all = 1'b0;
  bit start_now = 1'b0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%s", what);
    end
  endtask

  // EXPECTED OUTCOME OF ONE FRAME
  class expect_t;
    verdict_t verdict;
    int session;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [7:0] flags;
    logic [15:0] wnd;
    int len;
    bit mss_valid;
    logic [15:0] mss;
    bit ws_valid;
    logic [3:0] ws;
    bit ts_valid;
    logic [31:0] tsval;
    logic [31:0] tsecr;
    logic [31:0] arp_ip;
    logic [47:0] arp_mac;
    bit reply;
    logic [47:0] reply_mac;
    bit reply_vlan;
    logic [15:0] reply_tci;
    logic [31:0] reply_ip;
    logic [15:0] reply_peer_port;
    logic [15:0] reply_local_port;
    byte unsigned payload[$];
    int unsigned last_cycle;
  endclass

  class delivery_t;
    int session;
    logic [31:0] seq;
    byte unsigned data[$];
  endclass

  expect_t verdict_queue[$];
  expect_t summary_queue[$];
  expect_t arp_queue[$];
  expect_t reply_queue[$];
  expect_t decision_queue[$];
  delivery_t delivery_queue[$];
  int decision_handle_queue[$];

  // SESSION TABLE OF THE TESTBENCH
  logic [31:0] session_ip[SESSIONS];
  logic [15:0] session_peer_port[SESSIONS];
  logic [15:0] session_local_port[SESSIONS];
  logic [11:0] session_vlan_id[SESSIONS];
  bit session_valid[SESSIONS];

  function automatic int lookup_session(logic [31:0] ip, logic [15:0] peer_port,
                                        logic [15:0] local_port);
    for (int i = 0; i < SESSIONS; i++) begin
      if (session_valid[i] && session_ip[i] == ip && session_peer_port[i] == peer_port &&
          session_local_port[i] == local_port)
        return i;
    end
    return -1;
  endfunction

  task automatic write_session(int index, bit valid);
    @(negedge clk);
    cam_wr_valid = 1'b1;
    cam_wr_index = index[5:0];
    cam_wr_valid_bit = valid;
    cam_wr_peer_ip = session_ip[index];
    cam_wr_peer_port = session_peer_port[index];
    cam_wr_local_port = session_local_port[index];
    cam_wr_vlan_id = session_vlan_id[index];
    session_valid[index] = valid;
    @(negedge clk);
    cam_wr_valid = 1'b0;
  endtask

  task automatic load_sessions();
    for (int i = 0; i < SESSIONS; i++) begin
      session_ip[i] = 32'hc0a8_0000 | (i * 7 + 3);
      session_peer_port[i] = 16'd40000 + 16'(i * 13);
      session_local_port[i] = 16'd5000 + 16'(i % 4);
      case (i % 3)
        0: session_vlan_id[i] = 12'h000;
        1: session_vlan_id[i] = 12'h123;
        default: session_vlan_id[i] = 12'h7ab;
      endcase
      write_session(i, i < 60);
    end
  endtask

  // REFERENCE CHECKSUM
  function automatic logic [15:0] fold(longint unsigned total);
    while (total > 64'hffff) total = (total & 64'hffff) + (total >> 16);
    return total[15:0];
  endfunction

  function automatic longint unsigned sum_bytes(input byte unsigned f[$], input int start,
                                                input int count);
    longint unsigned total = 0;
    for (int i = 0; i < count; i += 2) begin
      total += {f[start+i], (i + 1 < count) ? f[start+i+1] : 8'h00};
    end
    return total;
  endfunction

  function automatic int get16(input byte unsigned f[$], input int at);
    return {f[at], f[at+1]};
  endfunction

  function automatic logic [31:0] get32(input byte unsigned f[$], input int at);
    return {f[at], f[at+1], f[at+2], f[at+3]};
  endfunction

  // REFERENCE PARSER
  // A plain byte-by-byte reading of the frame, independent of the word layout.
  function automatic expect_t reference(input byte unsigned f[$], input bit bad);
    expect_t e = new;
    int n = f.size();
    int l3;
    int etype;
    logic [47:0] dmac;
    int version;
    int ihl;
    int total;
    int t;
    int tcp_len;
    int doff;
    int i;
    bit malformed;
    logic [11:0] vlan_id = 12'h000;
    logic [15:0] tci = 16'h0000;
    bit has_tag = 1'b0;
    logic [31:0] src;
    logic [31:0] dst;
    longint unsigned pseudo;
    e.verdict = V_ACCEPTED;
    if (n <= 56) begin
      e.verdict = V_RUNT;
      return e;
    end
    if (bad) begin
      e.verdict = V_BAD;
      return e;
    end
    dmac = {f[0], f[1], f[2], f[3], f[4], f[5]};
    etype = get16(f, 12);
    l3 = 14;
    if (etype == 16'h8100) begin
      vlan_id = get16(f, 14) & 16'h0fff;
      tci = get16(f, 14);
      has_tag = 1'b1;
      etype = get16(f, 16);
      l3 = 18;
    end
    if (!(dmac == LOCAL_MAC || (dmac == 48'hffff_ffff_ffff && etype == 16'h0806))) begin
      e.verdict = V_DMAC;
      return e;
    end
    if (etype == 16'h0806) begin
      if (n - l3 >= 28 && get16(
              f, l3
          ) == 1 && get16(
              f, l3 + 2
          ) == 16'h0800 && f[l3+4] == 6 && f[l3+5] == 4 && get32(
              f, l3 + 24
          ) == LOCAL_IP && (get16(
              f, l3 + 6
          ) == 1 || get16(
              f, l3 + 6
          ) == 2)) begin
        e.verdict = (get16(f, l3 + 6) == 2) ? V_ARP_REPLY : V_ARP_REQUEST;
        e.arp_mac = {f[l3+8], f[l3+9], f[l3+10], f[l3+11], f[l3+12], f[l3+13]};
        e.arp_ip  = get32(f, l3 + 14);
      end else begin
        e.verdict = V_ARP_OTHER;
      end
      return e;
    end
    if (etype != 16'h0800) begin
      e.verdict = V_ETYPE;
      return e;
    end
    version = f[l3] >> 4;
    ihl = f[l3] & 15;
    total = get16(f, l3 + 2);
    if (version != 4 || ihl < 5 || total < ihl * 4 || total > n - l3) begin
      e.verdict = V_IP_HDR;
      return e;
    end
    if (fold(sum_bytes(f, l3, ihl * 4)) != 16'hffff) begin
      e.verdict = V_IP_CSUM;
      return e;
    end
    if ((f[l3+6] & 8'h20) != 0 || (((f[l3+6] & 8'h1f) << 8) | f[l3+7]) != 0) begin
      e.verdict = V_FRAG;
      return e;
    end
    if (f[l3+9] != 6) begin
      e.verdict = V_PROTO;
      return e;
    end
    src = get32(f, l3 + 12);
    dst = get32(f, l3 + 16);
    if (dst != LOCAL_IP) begin
      e.verdict = V_IP_DST;
      return e;
    end
    t = l3 + ihl * 4;
    tcp_len = total - ihl * 4;
    if (tcp_len < 20) begin
      e.verdict = V_TCP_HDR;
      return e;
    end
    doff = f[t+12] >> 4;
    if (doff < 5 || doff * 4 > tcp_len) begin
      e.verdict = V_TCP_HDR;
      return e;
    end
    malformed = 1'b0;
    i = t + 20;
    while (i < t + doff * 4) begin
      int kind = f[i];
      int length;
      if (kind == 0) break;
      if (kind == 1) begin
        i++;
        continue;
      end
      if (i + 1 >= t + doff * 4) begin
        malformed = 1'b1;
        break;
      end
      length = f[i+1];
      if (length < 2 || i + length > t + doff * 4) begin
        malformed = 1'b1;
        break;
      end
      if ((kind == 2 && length != 4) || (kind == 3 && length != 3) ||
          (kind == 4 && length != 2) || (kind == 8 && length != 10) ||
          (kind == 5 && !(length == 10 || length == 18 || length == 26 || length == 34))) begin
        malformed = 1'b1;
        break;
      end
      if (kind == 2) begin
        e.mss_valid = 1'b1;
        e.mss = get16(f, i + 2);
      end
      if (kind == 3) begin
        e.ws_valid = 1'b1;
        e.ws = (f[i+2] > 14) ? 4'd14 : f[i+2][3:0];
      end
      if (kind == 8) begin
        e.ts_valid = 1'b1;
        e.tsval = get32(f, i + 2);
        e.tsecr = get32(f, i + 6);
      end
      i += length;
    end
    if (malformed) begin
      e.verdict = V_TCP_HDR;
      return e;
    end
    pseudo = src[31:16] + src[15:0] + dst[31:16] + dst[15:0] + 6 + tcp_len;
    if (fold(pseudo + sum_bytes(f, t, tcp_len)) != 16'hffff) begin
      e.verdict = V_TCP_CSUM;
      return e;
    end
    e.seq   = get32(f, t + 4);
    e.ack   = get32(f, t + 8);
    e.flags = f[t+13];
    e.wnd   = get16(f, t + 14);
    e.len   = tcp_len - doff * 4;
    e.reply_mac = {f[6], f[7], f[8], f[9], f[10], f[11]};
    e.reply_vlan = has_tag;
    e.reply_tci = tci;
    e.reply_ip = src;
    e.reply_peer_port = get16(f, t);
    e.reply_local_port = get16(f, t + 2);
    e.session = lookup_session(src, get16(f, t), get16(f, t + 2));
    if (e.session < 0) begin
      e.verdict = V_NO_SESSION;
      e.reply = !e.flags[2];
      return e;
    end
    if (vlan_id != session_vlan_id[e.session]) begin
      e.verdict = V_VLAN;
      return e;
    end
    if (eng_closed[e.session]) begin
      e.verdict = V_CLOSED;
      e.reply = !e.flags[2];
      return e;
    end
    for (int b = 0; b < e.len; b++) e.payload.push_back(f[t+doff*4+b]);
    return e;
  endfunction

  // FRAME BUILDER
  class frame_spec;
    logic [47:0] dmac = LOCAL_MAC;
    logic [47:0] smac = 48'h02_99_88_77_66_55;
    bit vlan = 1'b0;
    logic [15:0] tci = 16'h0123;
    bit double_vlan = 1'b0;
    int etype = 16'h0800;
    int version = 4;
    int ihl = 5;
    int total_delta = 0;
    logic [15:0] ip_id = 16'h1234;
    bit more_frags = 1'b0;
    int frag_offset = 0;
    int proto = 6;
    logic [31:0] src = 32'hc0a8_0003;
    logic [31:0] dst = LOCAL_IP;
    bit ip_csum_bad = 1'b0;
    bit ip_sum_all_ones = 1'b0;
    logic [15:0] sport = 16'd40000;
    logic [15:0] dport = 16'd5000;
    logic [31:0] seq = 32'h1000_0000;
    logic [31:0] ack = 32'h2000_0000;
    logic [7:0] flags = 8'h18;
    logic [15:0] wnd = 16'hffff;
    byte unsigned options[$];
    int doff_override = -1;
    byte unsigned payload[$];
    bit tcp_csum_bad = 1'b0;
    bit tcp_csum_negative_zero = 1'b0;
    bit tcp_sum_all_ones = 1'b0;
    int arp_oper = 2;
    int arp_hlen = 6;
    int arp_ptype = 16'h0800;
    logic [47:0] arp_sha = 48'h02_aa_bb_cc_dd_ee;
    logic [31:0] arp_spa = 32'hc0a8_0001;
    logic [31:0] arp_tpa = LOCAL_IP;
    bit bad = 1'b0;
    int truncate = 0;
  endclass

  function automatic void put16(ref byte unsigned f[$], input int value);
    f.push_back(value[15:8]);
    f.push_back(value[7:0]);
  endfunction

  function automatic void put32(ref byte unsigned f[$], input logic [31:0] value);
    put16(f, value[31:16]);
    put16(f, value[15:0]);
  endfunction

  function automatic void build(frame_spec s, ref byte unsigned f[$]);
    int l3;
    int t;
    int total;
    int doff;
    longint unsigned pseudo;
    logic [15:0] sum;
    f.delete();
    for (int i = 5; i >= 0; i--) f.push_back(s.dmac[i*8+:8]);
    for (int i = 5; i >= 0; i--) f.push_back(s.smac[i*8+:8]);
    if (s.vlan) begin
      put16(f, 16'h8100);
      put16(f, s.tci);
    end
    if (s.double_vlan) begin
      put16(f, 16'h8100);
      put16(f, 16'h0456);
    end
    put16(f, s.etype);
    l3 = f.size();
    if (s.etype == 16'h0806) begin
      put16(f, 1);
      put16(f, s.arp_ptype);
      f.push_back(s.arp_hlen[7:0]);
      f.push_back(4);
      put16(f, s.arp_oper);
      for (int i = 5; i >= 0; i--) f.push_back(s.arp_sha[i*8+:8]);
      put32(f, s.arp_spa);
      for (int i = 0; i < 6; i++) f.push_back(0);
      put32(f, s.arp_tpa);
    end else begin
      doff  = (s.doff_override >= 0) ? s.doff_override : 5 + s.options.size() / 4;
      total = s.ihl * 4 + 20 + s.options.size() + s.payload.size() + s.total_delta;
      f.push_back({s.version[3:0], s.ihl[3:0]});
      f.push_back(0);
      put16(f, total);
      put16(f, s.ip_id);
      put16(f, {2'b00, s.more_frags, s.frag_offset[12:0]});
      f.push_back(64);
      f.push_back(s.proto[7:0]);
      put16(f, 0);
      put32(f, s.src);
      put32(f, s.dst);
      for (int i = 5; i < s.ihl; i++) put32(f, 32'h0101_0101 * (i + 1));
      // The identification is chosen so that the header sums to 0xFFFF
      // without its checksum, which is then zero.
      if (s.ip_sum_all_ones) begin
        f[l3+4] = 0;
        f[l3+5] = 0;
        sum = ~fold(sum_bytes(f, l3, s.ihl * 4));
        f[l3+4] = sum[15:8];
        f[l3+5] = sum[7:0];
      end
      sum = ~fold(sum_bytes(f, l3, s.ihl * 4));
      if (s.ip_csum_bad) sum = sum ^ 16'h0100;
      f[l3+10] = sum[15:8];
      f[l3+11] = sum[7:0];
      t = f.size();
      put16(f, s.sport);
      put16(f, s.dport);
      put32(f, s.seq);
      put32(f, s.ack);
      f.push_back({doff[3:0], 4'h0});
      f.push_back(s.flags);
      put16(f, s.wnd);
      put16(f, 0);
      put16(f, 0);
      foreach (s.options[i]) f.push_back(s.options[i]);
      foreach (s.payload[i]) f.push_back(s.payload[i]);
      // The last two payload bytes are chosen so that the segment sums to
      // 0xFFFF and the checksum field is zero.
      if (s.tcp_sum_all_ones && s.payload.size() >= 2 && s.payload.size() % 2 == 0) begin
        f[f.size()-2] = 0;
        f[f.size()-1] = 0;
        pseudo = s.src[31:16] + s.src[15:0] + s.dst[31:16] + s.dst[15:0] + 6 + (f.size() - t);
        sum = ~fold(pseudo + sum_bytes(f, t, f.size() - t));
        f[f.size()-2] = sum[15:8];
        f[f.size()-1] = sum[7:0];
      end
      pseudo = s.src[31:16] + s.src[15:0] + s.dst[31:16] + s.dst[15:0] + 6 + (f.size() - t);
      sum = ~fold(pseudo + sum_bytes(f, t, f.size() - t));
      if (s.tcp_csum_negative_zero && sum == 16'h0000) sum = 16'hffff;
      if (s.tcp_csum_bad) sum = sum + 16'h0001;
      f[t+16] = sum[15:8];
      f[t+17] = sum[7:0];
    end
    while (f.size() < 60) f.push_back(0);
    for (int i = 0; i < s.truncate; i++) void'(f.pop_back());
  endfunction

  // OPTION LAYOUTS
  function automatic void add_option(ref byte unsigned o[$], input int kind);
    case (kind)
      1: o.push_back(1);
      2: begin
        o.push_back(2);
        o.push_back(4);
        put16(o, $urandom_range(536, 9000));
      end
      3: begin
        o.push_back(3);
        o.push_back(3);
        o.push_back($urandom_range(0, 16));
      end
      4: begin
        o.push_back(4);
        o.push_back(2);
      end
      5: begin
        int blocks = $urandom_range(1, 4);
        o.push_back(5);
        o.push_back(2 + blocks * 8);
        for (int i = 0; i < blocks * 8; i++) o.push_back($urandom);
      end
      8: begin
        o.push_back(8);
        o.push_back(10);
        put32(o, $urandom);
        put32(o, $urandom);
      end
      default: begin
        int length = $urandom_range(2, 8);
        o.push_back(kind);
        o.push_back(length);
        for (int i = 2; i < length; i++) o.push_back($urandom);
      end
    endcase
  endfunction

  function automatic int option_size(int kind);
    case (kind)
      1: return 1;
      2: return 4;
      3: return 3;
      4: return 2;
      5: return 34;
      8: return 10;
      default: return 8;
    endcase
  endfunction

  function automatic void random_options(ref byte unsigned o[$], input int budget);
    int kinds[8] = '{1, 2, 3, 4, 5, 8, 30, 254};
    o.delete();
    while (1) begin
      int kind = kinds[$urandom_range(0, 7)];
      if ($urandom_range(0, 9) == 0) break;
      if (o.size() + option_size(kind) > budget) break;
      add_option(o, kind);
    end
    if (o.size() % 4 != 0 && $urandom_range(0, 1) == 0) begin
      o.push_back(0);
    end
    while (o.size() % 4 != 0) o.push_back(($urandom_range(0, 1) == 0) ? 1 : 0);
  endfunction

  // Five ways to break an option area: a length below 2, a length past the
  // end, a known kind with the wrong length, a kind with no length byte, and
  // a bad SACK length.
  function automatic void broken_options(ref byte unsigned o[$], input int how);
    o.delete();
    o.push_back(1);
    case (how)
      0: begin
        o.push_back(30);
        o.push_back($urandom_range(0, 1));
      end
      1: begin
        o.push_back(2);
        o.push_back(4);
        put16(o, 1460);
        o.push_back(30);
        o.push_back(9);
      end
      2: begin
        o.push_back(2);
        o.push_back(5);
        put16(o, 1460);
        o.push_back(0);
      end
      3: begin
        o.push_back(1);
        o.push_back(1);
        o.push_back(3);
      end
      default: begin
        o.push_back(5);
        o.push_back(12);
        for (int i = 0; i < 10; i++) o.push_back(i);
      end
    endcase
    while (o.size() % 4 != 0) o.push_back(0);
  endfunction

  function automatic void random_payload(ref byte unsigned p[$], input int length);
    p.delete();
    for (int i = 0; i < length; i++) p.push_back($urandom);
  endfunction

  function automatic frame_spec good_segment(int session);
    frame_spec s = new;
    s.src   = session_ip[session];
    s.sport = session_peer_port[session];
    s.dport = session_local_port[session];
    s.seq   = $urandom;
    s.ack   = $urandom;
    s.flags = $urandom;
    s.wnd   = $urandom;
    s.ip_id = $urandom;
    s.vlan  = (session_vlan_id[session] != 12'h000);
    s.tci   = {4'($urandom_range(0, 15)), session_vlan_id[session]};
    return s;
  endfunction

  // MAC DRIVER
  // Back-to-back frames keep mrx_valid high, so the driver ends a frame
  // without an idle cycle when gap is -1.
  task automatic send_frame(frame_spec s, input int gap, input verdict_t intended = V_RUNT);
    byte unsigned f[$];
    expect_t e;
    build(s, f);
    e = reference(f, s.bad);
    if (intended != V_RUNT)
      check(
          e.verdict == intended, $sformatf(
          "testbench: frame built for %s is %s in the reference", intended.name(), e.verdict.name()
          ));
    sent_frames++;
    if (e.verdict == V_RUNT) sent_runts++;
    else verdict_queue.push_back(e);
    if (e.verdict == V_ARP_REPLY || e.verdict == V_ARP_REQUEST) arp_queue.push_back(e);
    if (e.reply) reply_queue.push_back(e);
    send_words(f, s.bad, gap, e);
  endtask

  task automatic send_words(input byte unsigned f[$], input bit bad, input int gap,
                            input expect_t e);
    int words = (f.size() + 7) / 8;
    for (int w = 0; w < words; w++) begin
      if (w != 0 && word_gap_percent != 0 && $urandom_range(0, 99) < word_gap_percent) begin
        @(negedge clk);
        mrx_valid = 1'b0;
        mrx_first = 1'b0;
        mrx_last  = 1'b0;
        mrx_bad   = 1'b0;
        mrx_data  = {$urandom, $urandom};
      end
      if (start_now) start_now = 1'b0;
      else @(negedge clk);
      mrx_valid = 1'b1;
      mrx_first = (w == 0);
      mrx_last  = (w == words - 1);
      mrx_bad   = bad && (w == words - 1);
      for (int lane = 0; lane < 8; lane++) begin
        int at = w * 8 + lane;
        mrx_data[lane*8+:8] = (at < f.size()) ? f[at] : 8'h00;
        mrx_keep[lane] = (at < f.size());
      end
    end
    e.last_cycle = cycle;
    if (gap >= 0) begin
      @(negedge clk);
      mrx_valid = 1'b0;
      mrx_first = 1'b0;
      mrx_last  = 1'b0;
      mrx_bad   = 1'b0;
      repeat (gap) @(negedge clk);
    end
  endtask

  task automatic idle_mac();
    @(negedge clk);
    mrx_valid = 1'b0;
    mrx_first = 1'b0;
    mrx_last  = 1'b0;
    mrx_bad   = 1'b0;
  endtask

  // VERDICT, SUMMARY AND ARP MONITOR
  logic [31:0] counts_seen[VERDICTS];

  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < VERDICTS; i++) counts_seen[i] <= 0;
    end else begin
      for (int i = 0; i < VERDICTS; i++) begin
        if (counts[i] != counts_seen[i]) begin
          expect_t e;
          counts_seen[i] <= counts[i];
          check(counts[i] == counts_seen[i] + 1, "counter moved by more than one");
          if (verdict_queue.size() == 0) begin
            check(0, $sformatf("verdict %0d with no frame outstanding", i));
          end else begin
            e = verdict_queue.pop_front();
            verdict_seen[i]++;
            if (cycle - e.last_cycle > verdict_latency_max) verdict_latency_max = cycle - e.last_cycle;
            check(cycle - e.last_cycle <= 64, $sformatf(
                  "verdict counted %0d cycles after the last word", cycle - e.last_cycle));
            if (allow_full && e.verdict == V_ACCEPTED && (i == V_FIFO_FULL || i == V_SUM_FULL)) begin
              check(1, "");
            end else begin
              check(i == e.verdict, $sformatf("verdict %0d, expected %s", i, e.verdict.name()));
            end
            if (i == V_ACCEPTED) summary_queue.push_back(e);
          end
        end
      end
      if (prs_sum_valid && prs_sum_ready) begin
        expect_t e;
        if (summary_queue.size() == 0) begin
          check(0, "summary with none expected");
        end else begin
          e = summary_queue.pop_front();
          check(
              prs_sum_session == e.session && prs_sum_seq == e.seq && prs_sum_ack == e.ack &&
                    prs_sum_flags == e.flags && prs_sum_wnd == e.wnd && prs_sum_len == e.len,
              $sformatf(
              "summary header: session %0d seq %h ack %h flags %h wnd %h len %0d, expected %0d %h %h %h %h %0d",
              prs_sum_session,
              prs_sum_seq,
              prs_sum_ack,
              prs_sum_flags,
              prs_sum_wnd,
              prs_sum_len,
              e.session,
              e.seq,
              e.ack,
              e.flags,
              e.wnd,
              e.len
              ));
          check(
              prs_sum_mss_valid == e.mss_valid && (!e.mss_valid || prs_sum_mss == e.mss) &&
                    prs_sum_ws_valid == e.ws_valid && (!e.ws_valid || prs_sum_ws == e.ws) &&
                    prs_sum_ts_valid == e.ts_valid &&
                    (!e.ts_valid || (prs_sum_tsval == e.tsval && prs_sum_tsecr == e.tsecr)),
              $sformatf(
              "summary options: mss %b %h ws %b %h ts %b %h %h",
              prs_sum_mss_valid,
              prs_sum_mss,
              prs_sum_ws_valid,
              prs_sum_ws,
              prs_sum_ts_valid,
              prs_sum_tsval,
              prs_sum_tsecr
              ));
          check(prs_sum_handle[5] == (e.len == 0), "handle empty flag");
          if (measure_latency) begin
            automatic int latency = cycle - e.last_cycle;
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
          end
          if (e.len != 0) begin
            decision_queue.push_back(e);
            decision_handle_queue.push_back(prs_sum_handle);
          end
        end
      end
      if (prs_rsp_valid) begin
        expect_t e;
        if (reply_queue.size() == 0) begin
          check(0, "reset reply request with none expected");
        end else begin
          e = reply_queue.pop_front();
          check(
              prs_rsp_mac == e.reply_mac && prs_rsp_vlan == e.reply_vlan &&
                    (!e.reply_vlan || prs_rsp_tci == e.reply_tci) && prs_rsp_ip == e.reply_ip &&
                    prs_rsp_peer_port == e.reply_peer_port &&
                    prs_rsp_local_port == e.reply_local_port,
              $sformatf(
              "reply addresses: mac %h vlan %b tci %h ip %h ports %0d %0d, expected %h %b %h %h %0d %0d",
              prs_rsp_mac, prs_rsp_vlan, prs_rsp_tci, prs_rsp_ip, prs_rsp_peer_port,
              prs_rsp_local_port, e.reply_mac, e.reply_vlan, e.reply_tci, e.reply_ip,
              e.reply_peer_port, e.reply_local_port));
          check(prs_rsp_seq == e.seq && prs_rsp_ack == e.ack && prs_rsp_flags == e.flags &&
                    prs_rsp_len == e.len, $sformatf(
                "reply segment: seq %h ack %h flags %h len %0d, expected %h %h %h %0d",
                prs_rsp_seq, prs_rsp_ack, prs_rsp_flags, prs_rsp_len, e.seq, e.ack, e.flags,
                e.len));
        end
      end
      if (prs_arp_valid || prs_arp_req_valid) begin
        expect_t e;
        check(!(prs_arp_valid && prs_arp_req_valid), "ARP reply and request together");
        if (arp_queue.size() == 0) begin
          check(0, "ARP output with none expected");
        end else begin
          e = arp_queue.pop_front();
          if (prs_arp_valid) begin
            check(e.verdict == V_ARP_REPLY && prs_arp_ip == e.arp_ip && prs_arp_mac == e.arp_mac,
                  "ARP reply fields");
          end else begin
            check(
                e.verdict == V_ARP_REQUEST && prs_arp_req_ip == e.arp_ip &&
                      prs_arp_req_mac == e.arp_mac,
                "ARP request fields");
          end
        end
      end
    end
  end

  // ENGINE MODEL
  // Commits most segments, trimming some of them, and discards the rest.
  initial begin
    forever begin
      @(negedge clk);
      eng_rxc_valid = 1'b0;
      if (!rst && decision_queue.size() != 0) begin
        automatic expect_t e = decision_queue.pop_front();
        automatic int handle = decision_handle_queue.pop_front();
        automatic int trim = 0;
        automatic int length = e.len;
        automatic bit commit = engine_commit_all || ($urandom_range(0, 9) != 0);
        if (!engine_commit_all && $urandom_range(0, 3) == 0) begin
          trim   = $urandom_range(0, e.len);
          length = $urandom_range(0, e.len - trim);
        end
        eng_rxc_valid = 1'b1;
        eng_rxc_handle = handle[5:0];
        eng_rxc_commit = commit;
        eng_rxc_trim_front = trim[10:0];
        eng_rxc_len = length[10:0];
        eng_rxc_seq = e.seq + trim;
        if (commit && length != 0) begin
          automatic delivery_t d = new;
          d.session = e.session;
          d.seq = e.seq + trim;
          for (int i = 0; i < length; i++) d.data.push_back(e.payload[trim+i]);
          delivery_queue.push_back(d);
        end
      end
    end
  end

  // HOST MODEL
  byte unsigned received[$];

  always @(negedge clk) begin
    rxf_c2h_ready <= ($urandom_range(0, 99) >= c2h_stall_percent);
  end

  always @(posedge clk) begin
    if (rst) begin
      received.delete();
    end else if (rxf_c2h_valid && rxf_c2h_ready) begin
      for (int i = 0; i < 16; i++) begin
        if (rxf_c2h_keep[i]) received.push_back(rxf_c2h_data[i*8+:8]);
      end
      if (rxf_c2h_last) begin
        delivery_t d;
        if (delivery_queue.size() == 0) begin
          check(0, "C2H segment with none expected");
        end else begin
          d = delivery_queue.pop_front();
          check(
              rxf_c2h_session == d.session && rxf_c2h_seq == d.seq && rxf_c2h_len == d.data.size(),
              $sformatf(
              "C2H header session %0d seq %h len %0d, expected %0d %h %0d",
              rxf_c2h_session,
              rxf_c2h_seq,
              rxf_c2h_len,
              d.session,
              d.seq,
              d.data.size()
              ));
          check(received == d.data, $sformatf("C2H payload of %0d bytes differs", d.data.size()));
        end
        received.delete();
      end
    end
  end

  // TEST SEQUENCES
  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 200) begin
      @(negedge clk);
      if (verdict_queue.size() == 0 && summary_queue.size() == 0 &&
          decision_queue.size() == 0 && delivery_queue.size() == 0 && !prs_sum_valid &&
          !rxf_c2h_valid)
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic directed_frames();
    frame_spec s;
    byte unsigned o[$];

    // every header length with VLAN and without
    for (int ihl = 5; ihl <= 15; ihl++) begin
      for (int with_tag = 0; with_tag < 2; with_tag++) begin
        s = good_segment(ihl);
        s.ihl = ihl;
        s.vlan = with_tag || s.vlan;
        random_payload(s.payload, $urandom_range(0, 80));
        send_frame(s, 0, V_ACCEPTED);
      end
    end

    // option layouts
    s = good_segment(1);
    o = '{1, 1, 8, 10, 1, 2, 3, 4, 5, 6, 7, 8};
    s.options = o;
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(2);
    o = '{2, 4, 5, 180, 1, 3, 3, 7, 4, 2, 8, 10, 0, 0, 0, 1, 0, 0, 0, 2, 1, 1, 1, 0};
    s.options = o;
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(3);
    o = '{0, 2, 4, 5, 180, 0, 0, 0};
    s.options = o;
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(4);
    for (int i = 0; i < 40; i++) s.options.push_back(1);
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(5);
    for (int i = 0; i < 20; i++) begin
      s.options.push_back(4);
      s.options.push_back(2);
    end
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(6);
    o = '{30, 6, 1, 2, 3, 4, 3, 3, 20, 1, 2, 4, 2, 0, 1, 1};
    s.options = o;
    random_payload(s.payload, 9);
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(7);
    o = '{5, 34};
    for (int i = 0; i < 32; i++) o.push_back(i);
    o.push_back(1);
    o.push_back(1);
    o.push_back(4);
    o.push_back(2);
    s.options = o;
    send_frame(s, 0, V_ACCEPTED);
    for (int how = 0; how < 5; how++) begin
      s = good_segment(10 + how);
      broken_options(s.options, how);
      send_frame(s, 0, V_TCP_HDR);
    end

    // header errors
    s = good_segment(1);
    s.doff_override = 4;
    send_frame(s, 0, V_TCP_HDR);
    s = good_segment(1);
    s.doff_override = 15;
    send_frame(s, 0, V_TCP_HDR);
    s = good_segment(1);
    s.version = 6;
    send_frame(s, 0, V_IP_HDR);
    s = good_segment(1);
    s.ihl = 4;
    send_frame(s, 0, V_IP_HDR);
    s = good_segment(1);
    random_payload(s.payload, 30);
    s.total_delta = 20;
    send_frame(s, 0, V_IP_HDR);
    s = good_segment(1);
    random_payload(s.payload, 30);
    s.truncate = 4;
    send_frame(s, 0, V_IP_HDR);
    s = good_segment(1);
    s.total_delta = -2;
    random_payload(s.payload, 6);
    send_frame(s, 0, V_TCP_CSUM);

    // checksums
    s = good_segment(2);
    s.ip_csum_bad = 1'b1;
    send_frame(s, 0, V_IP_CSUM);
    s = good_segment(2);
    s.tcp_csum_bad = 1'b1;
    random_payload(s.payload, 33);
    send_frame(s, 0, V_TCP_CSUM);
    s = good_segment(2);
    random_payload(s.payload, 40);
    s.tcp_sum_all_ones = 1'b1;
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(2);
    s.ip_sum_all_ones = 1'b1;
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(2);
    s.ihl = 9;
    s.ip_sum_all_ones = 1'b1;
    s.vlan = 1'b1;
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(2);
    random_payload(s.payload, 40);
    s.tcp_sum_all_ones = 1'b1;
    s.tcp_csum_negative_zero = 1'b1;
    send_frame(s, 0, V_ACCEPTED);

    // fragments, protocol, addresses
    s = good_segment(3);
    s.more_frags = 1'b1;
    send_frame(s, 0, V_FRAG);
    s = good_segment(3);
    s.frag_offset = 185;
    send_frame(s, 0, V_FRAG);
    s = good_segment(3);
    s.proto = 17;
    send_frame(s, 0, V_PROTO);
    s = good_segment(3);
    s.dst = LOCAL_IP + 1;
    send_frame(s, 0, V_IP_DST);
    s = good_segment(3);
    s.dmac = LOCAL_MAC ^ 48'h1;
    send_frame(s, 0, V_DMAC);
    s = good_segment(3);
    s.dmac = 48'hffff_ffff_ffff;
    send_frame(s, 0, V_DMAC);
    s = good_segment(3);
    s.etype = 16'h86dd;
    send_frame(s, 0, V_ETYPE);
    s = good_segment(3);
    s.vlan = 1'b1;
    s.double_vlan = 1'b1;
    send_frame(s, 0, V_ETYPE);
    s = good_segment(3);
    s.bad = 1'b1;
    send_frame(s, 0, V_BAD);
    s = good_segment(3);
    s.sport = s.sport ^ 16'h8000;
    send_frame(s, 0, V_NO_SESSION);
    s = good_segment(61);
    send_frame(s, 0, V_NO_SESSION);

    // segments for CLOSED sessions and without a session ask for a reset unless they carry RST
    wait_quiet();
    eng_closed[9] = 1'b1;
    s = good_segment(9);
    s.flags = 8'h02;
    send_frame(s, 0, V_CLOSED);
    s = good_segment(9);
    s.flags = 8'h14;
    send_frame(s, 0, V_CLOSED);
    s = good_segment(9);
    s.flags = 8'h11;
    random_payload(s.payload, 37);
    send_frame(s, 0, V_CLOSED);
    s = good_segment(9);
    s.vlan = 1'b1;
    s.tci[11:0] = 12'h555;
    send_frame(s, 0, V_VLAN);
    s = good_segment(9);
    s.sport = s.sport ^ 16'h0100;
    s.flags = 8'h04;
    send_frame(s, 0, V_NO_SESSION);
    s = good_segment(10);
    s.dport = 16'd80;
    s.flags = 8'h02;
    s.vlan = 1'b1;
    s.tci = 16'ha00b;
    send_frame(s, 0, V_NO_SESSION);
    wait_quiet();
    eng_closed[9] = 1'b0;
    s = good_segment(9);
    s.flags = 8'h02;
    send_frame(s, 0, V_ACCEPTED);
    wait_quiet();

    // VLAN ID against the session's
    s = good_segment(4);
    s.tci[11:0] = 12'h124;
    send_frame(s, 0, V_VLAN);
    s = good_segment(4);
    s.vlan = 1'b0;
    send_frame(s, 0, V_VLAN);
    s = good_segment(5);
    s.tci[11:0] = 12'h123;
    send_frame(s, 0, V_VLAN);
    s = good_segment(6);
    s.vlan = 1'b1;
    s.tci = 16'he000;
    random_payload(s.payload, 20);
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(6);
    s.vlan = 1'b1;
    s.tci = 16'h0001;
    send_frame(s, 0, V_VLAN);
    s = good_segment(7);
    s.tci[15:12] = 4'hf;
    send_frame(s, 0, V_ACCEPTED);
    s = good_segment(7);
    s.tci[11:0] = 12'h124;
    s.sport = s.sport ^ 16'h0001;
    send_frame(s, 0, V_NO_SESSION);

    // ARP
    s = new;
    s.etype = 16'h0806;
    s.dmac = 48'hffff_ffff_ffff;
    s.arp_oper = 1;
    send_frame(s, 0, V_ARP_REQUEST);
    s = new;
    s.etype = 16'h0806;
    s.arp_oper = 2;
    send_frame(s, 0, V_ARP_REPLY);
    s = new;
    s.etype = 16'h0806;
    s.vlan = 1'b1;
    s.arp_oper = 2;
    send_frame(s, 0, V_ARP_REPLY);
    s = new;
    s.etype = 16'h0806;
    s.arp_tpa = LOCAL_IP ^ 32'h1;
    send_frame(s, 0, V_ARP_OTHER);
    s = new;
    s.etype = 16'h0806;
    s.arp_oper = 3;
    send_frame(s, 0, V_ARP_OTHER);
    s = new;
    s.etype = 16'h0806;
    s.arp_hlen = 8;
    send_frame(s, 0, V_ARP_OTHER);
    s = new;
    s.etype = 16'h0806;
    s.arp_ptype = 16'h86dd;
    send_frame(s, 0, V_ARP_OTHER);

    // a runt is counted on its own
    s = good_segment(3);
    s.truncate = 8;
    send_frame(s, 0);
  endtask

  function automatic frame_spec random_frame();
    frame_spec s;
    int pick = $urandom_range(0, 99);
    int session = $urandom_range(0, SESSIONS - 1);
    s = good_segment(session);
    if ($urandom_range(0, 15) == 0) s.vlan = !s.vlan;
    s.ihl = ($urandom_range(0, 1) == 0) ? 5 : $urandom_range(5, 15);
    if ($urandom_range(0, 2) != 0) random_options(s.options, 40);
    case ($urandom_range(
        0, 3
    ))
      0: random_payload(s.payload, 0);
      1: random_payload(s.payload, $urandom_range(1, 16));
      2: random_payload(s.payload, $urandom_range(17, 300));
      default: random_payload(s.payload, $urandom_range(300, 1400));
    endcase
    if (pick < 70) return s;
    case (pick)
      70, 71: s.ip_csum_bad = 1'b1;
      72, 73, 74: s.tcp_csum_bad = 1'b1;
      75: s.more_frags = 1'b1;
      76: s.proto = 1;
      77: s.dst = $urandom;
      78: s.dmac = $urandom;
      79: s.bad = 1'b1;
      80, 81: broken_options(s.options, $urandom_range(0, 4));
      82: s.doff_override = $urandom_range(0, 15);
      83: s.total_delta = $urandom_range(1, 40);
      84: s.sport = $urandom;
      85: s.truncate = $urandom_range(1, 20);
      86: s.etype = 16'h0806;
      87: s.ihl = $urandom_range(0, 4);
      88: s.frag_offset = $urandom_range(1, 8191);
      89: s.total_delta = -$urandom_range(1, 3);
      90: s.tcp_sum_all_ones = 1'b1;
      default: begin
      end
    endcase
    return s;
  endfunction

  task automatic random_traffic(int frames, bit back_to_back);
    for (int i = 0; i < frames; i++) begin
      frame_spec s = random_frame();
      send_frame(s, back_to_back ? -1 : $urandom_range(0, 3));
    end
    idle_mac();
  endtask

  task automatic minimum_frames(int frames);
    for (int i = 0; i < frames; i++) begin
      frame_spec s = good_segment($urandom_range(0, 7));
      if (i % 3 == 1) s.ip_csum_bad = 1'b1;
      send_frame(s, -1);
    end
    idle_mac();
  endtask

  // The host stops and the FIFO is filled to its last row. A segment one
  // row too long is dropped and one that fits exactly is taken.
  task automatic fifo_boundary();
    frame_spec s;
    engine_commit_all = 1'b1;
    c2h_stall_percent = 100;
    for (int i = 0; i < 15; i++) begin
      s = good_segment(i);
      random_payload(s.payload, 1024);
      send_frame(s, 2, V_ACCEPTED);
    end
    s = good_segment(20);
    random_payload(s.payload, 1025);
    send_frame(s, 2, V_ACCEPTED);
    verdict_queue[$].verdict = V_FIFO_FULL;
    s = good_segment(21);
    random_payload(s.payload, 1024);
    send_frame(s, 2, V_ACCEPTED);
    s = good_segment(22);
    random_payload(s.payload, 1);
    send_frame(s, 2, V_ACCEPTED);
    verdict_queue[$].verdict = V_FIFO_FULL;
    s = good_segment(23);
    send_frame(s, 2, V_ACCEPTED);
    repeat (100) @(negedge clk);
    check(rxf_free_rows == 0, $sformatf("FIFO left with %0d free rows", rxf_free_rows));
    c2h_stall_percent = 0;
    wait_quiet();
    engine_commit_all = 1'b0;
  endtask

  task automatic reset_in_traffic();
    frame_spec s = good_segment(1);
    byte unsigned f[$];
    random_payload(s.payload, 500);
    build(s, f);
    fork
      begin
        expect_t e = new;
        send_words(f, 1'b0, 0, e);
      end
      begin
        repeat (20) @(negedge clk);
        rst = 1'b1;
      end
    join_any
    disable fork;
    mrx_valid = 1'b0;
    repeat (3) @(negedge clk);
    verdict_queue.delete();
    summary_queue.delete();
    arp_queue.delete();
    reply_queue.delete();
    decision_queue.delete();
    decision_handle_queue.delete();
    delivery_queue.delete();
    sent_frames = 0;
    sent_runts  = 0;
    check(counts[VERDICTS] == 0 && counts[V_ACCEPTED] == 0, "counters cleared by reset");
    check(!prs_sum_valid && !rxf_c2h_valid, "outputs idle in reset");
    // The CAM is cleared by reset as well and is loaded again. The first word
    // of the next frame is presented in the first cycle out of reset.
    s = good_segment(1);
    s.dport = s.dport ^ 16'h8000;
    rst = 1'b0;
    start_now = 1'b1;
    send_frame(s, 0, V_NO_SESSION);
    load_sessions();
  endtask

  initial begin
    for (int i = 0; i < VERDICTS; i++) verdict_seen[i] = 0;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    load_sessions();
    // these sessions stay CLOSED for the random traffic
    eng_closed[59:54] = 6'h3f;

    directed_frames();
    wait_quiet();

    minimum_frames(200);
    wait_quiet();

    random_traffic(RANDOM_FRAMES, 1'b0);
    wait_quiet();

    random_traffic(RANDOM_FRAMES / 2, 1'b1);
    wait_quiet();

    // idle cycles inside frames
    word_gap_percent = 20;
    random_traffic(RANDOM_FRAMES / 4, 1'b1);
    wait_quiet();
    word_gap_percent = 0;

    // backpressure fills the summary queue and then the FIFO
    measure_latency = 1'b0;
    allow_full = 1'b1;
    c2h_stall_percent = 100;
    prs_sum_ready = 1'b0;
    random_traffic(40, 1'b1);
    prs_sum_ready = 1'b1;
    random_traffic(400, 1'b1);
    repeat (2000) @(negedge clk);
    c2h_stall_percent = 50;
    wait_quiet();
    allow_full = 1'b0;
    c2h_stall_percent = 0;

    fifo_boundary();

    // CAM entries changed between frames
    write_session(5, 1'b0);
    begin
      automatic frame_spec s = good_segment(5);
      send_frame(s, 0, V_NO_SESSION);
    end
    wait_quiet();
    write_session(5, 1'b1);
    begin
      automatic frame_spec s = good_segment(5);
      send_frame(s, 0, V_ACCEPTED);
    end
    wait_quiet();

    reset_in_traffic();
    random_traffic(300, 1'b1);
    wait_quiet();

    check(counts[VERDICTS] == sent_frames, $sformatf(
          "frame counter %0d, sent %0d", counts[VERDICTS], sent_frames));
    check(counts[VERDICTS+1] == sent_runts, "runt counter");
    check(verdict_seen[V_FIFO_FULL] != 0, "FIFO-full drops seen");
    check(verdict_seen[V_SUM_FULL] != 0, "summary-full drops seen");
    check(verdict_seen[V_VLAN] != 0, "VLAN mismatches seen");
    check(arp_queue.size() == 0, "ARP outputs outstanding");
    check(reply_queue.size() == 0, "reset reply requests outstanding");
    check(verdict_seen[V_CLOSED] != 0, "closed-session verdicts seen");

    $display("latency from mrx_last to prs_sum_valid: %0d to %0d cycles", latency_min, latency_max);
    $display("latency from mrx_last to the verdict counter: at most %0d cycles", verdict_latency_max);
    for (int i = 0; i < VERDICTS; i++) begin
      verdict_t v;
      v = verdict_t'(i);
      $display("  %s %0d", v.name(), verdict_seen[i]);
    end
    if (errors != 0) $fatal(1, "FAIL: %0d of %0d checks failed", errors, checks);
    $display("PASS tb_mst_rx_parser: %0d checks", checks);
    $finish;
  end

endmodule
