// Unit test of the frame builder against a byte-level frame generator.
`timescale 1ns / 1ps

module tb_mst_frame_builder;

  `include "mst_defs.vh"

  localparam integer SESSIONS = 64;
  localparam integer FRAMES = 6000;
  localparam integer WATCHDOG_CYCLES = 400_000;
  localparam integer PT_LATENCY = 3;  // deepest patcher model
  int pt_latency = 2;  // +pt_latency=N selects 0 to PT_LATENCY
  localparam integer CACHE_SETTLE = 160;  // idle cycles after a configuration round
  localparam integer ARP_ENTRIES = 8;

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

  // DUT SIGNALS
  logic [31:0] ts_clock;
  logic ord_start = 0;
  logic [1:0] ord_start_tag = 0;
  logic [5:0] ord_start_session = 0;
  logic [2:0] ord_start_tmpl = 0;
  logic [8:0] ord_start_len = 0;
  logic [15:0] ord_start_psum = 0;
  logic ord_start_lane4 = 0;
  logic sch_prep_stb = 0;
  logic [1:0] sch_prep_class = 0;
  logic [5:0] sch_prep_session = 0;
  logic [2:0] sch_prep_ctrl = 0;
  logic sch_prep_arp_reply = 0;
  logic sch_prep_rst_reply = 0;
  logic [47:0] rsp_mac = 0;
  logic rsp_vlan = 0;
  logic [15:0] rsp_tci = 0;
  logic [31:0] rsp_ip = 0;
  logic [15:0] rsp_peer_port = 0;
  logic [15:0] rsp_local_port = 0;
  logic [31:0] rsp_seq = 0;
  logic [31:0] rsp_ack = 0;
  logic [7:0] rsp_flags = 0;
  logic [15:0] rsp_ip_sum = 0;
  logic [15:0] rsp_tcp_sum = 0;
  wire bld_rsp_done;
  logic sch_prep_cancel = 0;
  logic sch_start = 0;
  logic sch_start_lane4 = 0;
  wire bld_prep_idle;
  wire bld_prep_ready;
  wire bld_prep_drop;
  wire bld_free;
  wire bld_arp_reply_pending;
  logic sch_blk_valid = 0;
  logic [5:0] sch_blk_session = 0;
  wire bld_blk_ready;
  wire bld_tpl_rd_req;
  wire bld_tpl_rd_en;
  wire [11:0] bld_tpl_rd_addr;
  logic [255:0] tpl_rd_data;
  logic tpl_read = 1'b0;
  logic [255:0] tpl_macro_row;
  wire [5:0] bld_sqa_session;
  wire [31:0] sqa_snd_nxt;
  wire [5:0] bld_stb_session;
  logic [47:0] cfg_local_mac;
  logic [SESSIONS-1:0] stb_vlan_on_vec;
  logic [SESSIONS*16-1:0] stb_vlan_tci_vec;
  logic [SESSIONS*ARP_ENTRIES-1:0] stb_hop_match;
  logic [ARP_ENTRIES-1:0] stb_arp_valid;
  logic [ARP_ENTRIES*48-1:0] stb_arp_mac;
  logic [SESSIONS-1:0] eng_ts_on_vec;
  logic [31:0] stb_local_ip;
  logic [31:0] stb_peer_ip;
  logic [15:0] stb_local_port;
  logic [15:0] stb_peer_port;
  logic [15:0] stb_ip_sum;
  logic [15:0] stb_tcp_sum;
  logic [15:0] stb_mss;
  logic [3:0] stb_wscale;
  logic stb_ts_offer;
  wire [5:0] bld_eng_session;
  logic [31:0] eng_rcv_nxt;
  logic [15:0] eng_rcv_wnd;
  logic [31:0] eng_ts_recent;
  logic eng_ts_on;
  logic [31:0] eng_snd_una;
  logic [3:0] eng_state;
  logic eng_fin_sent;
  logic [31:0] eng_iss;
  logic [15:0] eng_mss;
  logic eng_snd_wscale_ok;
  logic eng_rst_reply;
  logic eng_rst_ack_form;
  logic [31:0] eng_rst_seq;
  wire bld_seg_req;
  wire [5:0] bld_seg_session;
  wire bld_seg_kind;
  logic rtb_seg_ack = 0;
  logic rtb_seg_found = 0;
  logic [31:0] rtb_seg_seq = 0;
  logic [10:0] rtb_seg_len = 0;
  logic [15:0] rtb_seg_psum = 0;
  logic [7:0] rtb_seg_flags = 0;
  logic [10:0] rtb_seg_handle = 0;
  wire bld_seg_start;
  wire bld_seg_cancel;
  wire bld_pay_start;
  wire [10:0] bld_pay_handle;
  wire [10:0] bld_pay_len;
  logic rtb_pay_valid = 0;
  logic [63:0] rtb_pay_data = 0;
  logic rtb_pay_last = 0;
  logic prs_arp_req_valid = 0;
  logic [5:0] prs_arp_req_session = 0;
  logic [31:0] prs_arp_req_ip = 0;
  logic [47:0] prs_arp_req_mac = 0;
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
  wire pt_valid;
  wire pt_last;
  wire pt_abort;
  logic [15:0] pt_payload_sum = 16'h0;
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

  mst_frame_builder u_dut (.*);

  // SESSION TABLE AND ENGINE MODELS
  logic [ARP_ENTRIES-1:0] cfg_hop_match[SESSIONS];  // ARP entries that hold the next hop
  logic [47:0] arp_mac[ARP_ENTRIES];
  logic [ARP_ENTRIES-1:0] arp_valid;
  logic cfg_vlan_on[SESSIONS];
  logic [15:0] cfg_vlan_tci[SESSIONS];
  logic [31:0] cfg_local_ip[SESSIONS];
  logic [31:0] cfg_peer_ip[SESSIONS];
  logic [15:0] cfg_local_port[SESSIONS];
  logic [15:0] cfg_peer_port[SESSIONS];
  logic [15:0] cfg_mss[SESSIONS];
  logic [3:0] cfg_wscale[SESSIONS];
  logic cfg_ts_offer[SESSIONS];
  logic [31:0] st_rcv_nxt[SESSIONS];
  logic [15:0] st_rcv_wnd[SESSIONS];
  logic [31:0] st_ts_recent[SESSIONS];
  logic st_ts_on[SESSIONS];
  logic [31:0] st_snd_una[SESSIONS];
  logic [31:0] st_snd_nxt[SESSIONS];
  logic [3:0] st_state[SESSIONS];
  logic st_fin_sent[SESSIONS];
  logic [31:0] st_iss[SESSIONS];
  logic st_wscale_ok[SESSIONS];
  logic st_rst_reply[SESSIONS];
  logic st_rst_ack_form[SESSIONS];
  logic [31:0] st_rst_seq[SESSIONS];
  byte unsigned tpl_bytes[SESSIONS][MST_TMPLS][MST_PAYLOAD_MAX];

  function automatic logic [15:0] fold(input longint unsigned total);
    longint unsigned value = total;
    while (value > 64'hffff) value = (value & 64'hffff) + (value >> 16);
    return value[15:0];
  endfunction

  function automatic logic [15:0] model_ip_sum(input int s);
    return fold(longint'(16'h4500) + 16'h4000 + 16'h4006 + cfg_local_ip[s][31:16] +
                cfg_local_ip[s][15:0] + cfg_peer_ip[s][31:16] + cfg_peer_ip[s][15:0]);
  endfunction

  function automatic logic [15:0] model_tcp_sum(input int s);
    return fold(longint'(cfg_local_ip[s][31:16]) + cfg_local_ip[s][15:0] + cfg_peer_ip[s][31:16] +
                cfg_peer_ip[s][15:0] + 16'd6 + cfg_local_port[s] + cfg_peer_port[s]);
  endfunction

  assign sqa_snd_nxt = st_snd_nxt[bld_sqa_session];

  // The lowest valid entry that holds the session's next hop gives its peer MAC.
  function automatic logic [47:0] peer_mac_of(input int s);
    for (int e = 0; e < ARP_ENTRIES; e++) if (cfg_hop_match[s][e] && arp_valid[e]) return arp_mac[e];
    return 48'd0;
  endfunction

  // first-word sources are the table's and the ARP cache's registers themselves
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      stb_vlan_on_vec[s] = cfg_vlan_on[s];
      stb_vlan_tci_vec[16*s+:16] = cfg_vlan_tci[s];
      stb_hop_match[ARP_ENTRIES*s+:ARP_ENTRIES] = cfg_hop_match[s];
    end
    for (int e = 0; e < ARP_ENTRIES; e++) stb_arp_mac[48*e+:48] = arp_mac[e];
    stb_arp_valid = arp_valid;
    for (int s = 0; s < SESSIONS; s++) eng_ts_on_vec[s] = st_ts_on[s];
  end

  always @(posedge clk) begin
    stb_local_ip      <= cfg_local_ip[bld_stb_session];
    stb_peer_ip       <= cfg_peer_ip[bld_stb_session];
    stb_local_port    <= cfg_local_port[bld_stb_session];
    stb_peer_port     <= cfg_peer_port[bld_stb_session];
    stb_ip_sum        <= model_ip_sum(bld_stb_session);
    stb_tcp_sum       <= model_tcp_sum(bld_stb_session);
    stb_mss           <= cfg_mss[bld_stb_session];
    stb_wscale        <= cfg_wscale[bld_stb_session];
    stb_ts_offer      <= cfg_ts_offer[bld_stb_session];
    eng_rcv_nxt       <= st_rcv_nxt[bld_eng_session];
    eng_rcv_wnd       <= st_rcv_wnd[bld_eng_session];
    eng_ts_recent     <= st_ts_recent[bld_eng_session];
    eng_ts_on         <= st_ts_on[bld_eng_session];
    eng_snd_una       <= st_snd_una[bld_eng_session];
    eng_state         <= st_state[bld_eng_session];
    eng_fin_sent      <= st_fin_sent[bld_eng_session];
    eng_iss           <= st_iss[bld_eng_session];
    eng_mss           <= 16'd1460;
    eng_snd_wscale_ok <= st_wscale_ok[bld_eng_session];
    eng_rst_reply     <= st_rst_reply[bld_eng_session];
    eng_rst_ack_form  <= st_rst_ack_form[bld_eng_session];
    eng_rst_seq       <= st_rst_seq[bld_eng_session];
    // template store: the macro on the read edge, its row register on the next one
    tpl_read <= bld_tpl_rd_en;
    if (bld_tpl_rd_en) begin
      for (int i = 0; i < 32; i++) begin
        tpl_macro_row[8*i+:8] <= tpl_bytes[bld_tpl_rd_addr[11:6]][bld_tpl_rd_addr[5:3]][32*bld_tpl_rd_addr[2:0]+i];
      end
    end
    if (tpl_read) tpl_rd_data <= tpl_macro_row;
  end

  logic ts_hold = 0;
  always @(posedge clk) begin
    if (rst) ts_clock <= 32'hffff_ff00;
    else if (!ts_hold) ts_clock <= ts_clock + 32'd1;
  end

  task automatic randomize_config(input int s);
    // mostly one entry, sometimes none or several
    case ($urandom_range(0, 7))
      0: cfg_hop_match[s] <= '0;
      1: cfg_hop_match[s] <= $urandom;
      default: cfg_hop_match[s] <= 1 << $urandom_range(0, ARP_ENTRIES - 1);
    endcase
    cfg_vlan_on[s]    <= $urandom_range(0, 1);
    cfg_vlan_tci[s]   <= $urandom;
    cfg_local_ip[s]   <= $urandom;
    cfg_peer_ip[s]    <= $urandom;
    cfg_local_port[s] <= $urandom;
    cfg_peer_port[s]  <= $urandom;
    cfg_mss[s]        <= $urandom_range(536, 1460);
    cfg_wscale[s]     <= ($urandom_range(0, 3) == 0) ? 4'd15 : $urandom_range(0, 14);
    cfg_ts_offer[s]   <= $urandom_range(0, 1);
    st_ts_on[s]       <= $urandom_range(0, 1);
  endtask

  task automatic randomize_state(input int s);
    logic [31:0] una = ($urandom_range(0, 15) == 0) ? 32'd0 : $urandom;  // zero: SEQ wraps below
    st_rcv_nxt[s]      <= $urandom;
    st_rcv_wnd[s]      <= $urandom;
    st_ts_recent[s]    <= $urandom;
    st_snd_una[s]      <= una;
    st_snd_nxt[s]      <= una + $urandom_range(0, 3000);
    st_state[s]        <= $urandom_range(0, 10);
    st_fin_sent[s]     <= $urandom_range(0, 1);
    st_iss[s]          <= $urandom;
    st_wscale_ok[s]    <= $urandom_range(0, 1);
    st_rst_reply[s]    <= $urandom_range(0, 1);
    st_rst_ack_form[s] <= $urandom_range(0, 1);
    st_rst_seq[s]      <= $urandom;
  endtask

  int wscale_omitted = 0;
  int rst_forms[3];  // abort, SEQ=SEG.ACK, SEQ 0 with ACK
  int fin_retransmits = 0;
  int fin_first_closing = 0;  // first FIN after the close moved the state

  // REFERENCE FRAME GENERATOR
  class frame_t;
    int id;
    bit order;
    int cls;
    int ctrl;
    bit arp_reply;
    int session;
    bit lane4;
    int tag;
    int tmpl;
    int len;
    logic [15:0] psum;
    logic [31:0] desc_seq;
    logic [7:0] desc_flags;
    int handle;
    logic [31:0] arp_ip;
    logic [47:0] arp_mac;
    byte unsigned bytes[$];
    int payload_pos;
    int csum_pos;
    logic [15:0] tcp_sum;
    bit aborted;
    bit zero_sum;
    // event fields
    logic [2:0] kind;
    logic [7:0] flags;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [15:0] wnd;
    logic [31:0] tsval;
  endclass

  function automatic logic [15:0] sum_bytes(ref byte unsigned q[$], input int from, input int count,
                                            input longint unsigned start);
    longint unsigned total = start;
    for (int i = 0; i < count; i += 2) begin
      total += {q[from+i], (i + 1 < count) ? q[from+i+1] : 8'd0};
    end
    return fold(total);
  endfunction

  task automatic push16(ref byte unsigned q[$], input logic [15:0] value);
    q.push_back(value[15:8]);
    q.push_back(value[7:0]);
  endtask

  task automatic push32(ref byte unsigned q[$], input logic [31:0] value);
    push16(q, value[31:16]);
    push16(q, value[15:0]);
  endtask

  task automatic push48(ref byte unsigned q[$], input logic [47:0] value);
    push16(q, value[47:32]);
    push32(q, value[31:0]);
  endtask

  function automatic byte unsigned payload_byte(frame_t f, int i);
    if (f.order) return tpl_bytes[f.session][f.tmpl][i];
    return seg_payload[f.handle][i];
  endfunction

  // Builds the expected bytes and event fields from the model state of the start cycle.
  task automatic build_expected(frame_t f, input logic [31:0] tsval, input logic [15:0] ip_id);
    int s = f.session;
    bit is_arp = !f.order && f.cls == MST_CLASS_CTRL && f.ctrl == MST_CTRL_ARP;
    bit mss_on = 0, ws_on = 0, ts_on = st_ts_on[s], ack_on = 1;
    logic [ 7:0] flags = 8'h10;
    logic [31:0] seq = st_snd_nxt[s];
    logic [31:0] ack = st_rcv_nxt[s];
    logic [31:0] tsecr = st_ts_recent[s];
    int opt_len, tcp_len, ip_start, tcp_start;
    byte unsigned q[$];
    longint unsigned pseudo;

    if (f.order) begin
      flags = 8'h18;
    end else if (f.cls == MST_CLASS_RETX) begin
      seq   = f.desc_seq;
      flags = f.desc_flags | 8'h10;
    end else if (f.cls == MST_CLASS_HOST) begin
      flags = f.desc_flags | 8'h10;
    end else begin
      case (f.ctrl)
        MST_CTRL_SYN: begin
          seq = st_iss[s];
          ack_on = 0;
          flags = 8'h02;
          mss_on = 1;
          ws_on = cfg_wscale[s] != 15;
          ts_on = cfg_ts_offer[s];
          tsecr = 0;
          if (!ws_on) wscale_omitted++;
        end
        MST_CTRL_SYNACK: begin
          seq = st_iss[s];
          flags = 8'h12;
          mss_on = 1;
          ws_on = st_wscale_ok[s] && cfg_wscale[s] != 15;
          if (st_wscale_ok[s] && !ws_on) wscale_omitted++;
        end
        MST_CTRL_FIN: begin
          // a FIN that was sent already is counted in SND.NXT, whatever the state
          flags = 8'h11;
          if (st_fin_sent[s]) begin
            seq = st_snd_nxt[s] - 1;
            fin_retransmits++;
          end else if (st_state[s] inside {MST_STATE_FIN_WAIT_1, MST_STATE_LAST_ACK}) begin
            fin_first_closing++;
          end
        end
        MST_CTRL_RST: begin
          // RFC 9293 section 3.5.2 for replies, SEQ=SND.NXT for a host abort
          ack_on = 0;
          flags  = 8'h04;
          if (!st_rst_reply[s]) begin
            rst_forms[0]++;
          end else if (!st_rst_ack_form[s]) begin
            seq = st_rst_seq[s];
            rst_forms[1]++;
          end else begin
            seq = 0;
            ack_on = 1;
            ack = st_rst_seq[s];
            flags = 8'h14;
            rst_forms[2]++;
          end
        end
        MST_CTRL_PROBE: seq = st_snd_una[s] - 1;
        MST_CTRL_KEEPALIVE: seq = st_snd_nxt[s] - 1;
        default: ;
      endcase
    end

    // ethernet
    push48(q, is_arp ? (f.arp_reply ? f.arp_mac : 48'hffff_ffff_ffff) : peer_mac_of(s));
    push48(q, cfg_local_mac);
    if (cfg_vlan_on[s]) begin
      push16(q, 16'h8100);
      push16(q, cfg_vlan_tci[s]);
    end
    push16(q, is_arp ? 16'h0806 : 16'h0800);

    if (is_arp) begin
      push16(q, 16'h0001);
      push16(q, 16'h0800);
      q.push_back(8'd6);
      q.push_back(8'd4);
      push16(q, f.arp_reply ? 16'd2 : 16'd1);
      push48(q, cfg_local_mac);
      push32(q, cfg_local_ip[s]);
      push48(q, f.arp_reply ? f.arp_mac : 48'd0);
      push32(q, f.arp_reply ? f.arp_ip : cfg_peer_ip[s]);
      f.bytes = q;
      f.kind  = MST_TXE_CTRL;
      f.flags = f.arp_reply ? 8'd2 : 8'd1;
      f.seq   = 0;
      f.ack   = 0;
      f.wnd   = 0;
      f.tsval = 0;
      return;
    end

    opt_len  = (mss_on ? 4 : 0) + (ws_on ? 4 : 0) + (ts_on ? 12 : 0);
    tcp_len  = 20 + opt_len;

    // ipv4
    ip_start = q.size();
    push16(q, 16'h4500);
    push16(q, 16'(20 + tcp_len + f.len));
    push16(q, ip_id);
    push16(q, 16'h4000);
    push16(q, 16'h4006);
    push16(q, 16'h0000);
    push32(q, cfg_local_ip[s]);
    push32(q, cfg_peer_ip[s]);
    begin
      logic [15:0] ip_csum = ~sum_bytes(q, ip_start, 20, 0);
      q[ip_start+10] = ip_csum[15:8];
      q[ip_start+11] = ip_csum[7:0];
    end

    // tcp
    tcp_start = q.size();
    push16(q, cfg_local_port[s]);
    push16(q, cfg_peer_port[s]);
    push32(q, seq);
    push32(q, ack_on ? ack : 32'd0);
    q.push_back(8'(tcp_len / 4 * 16));
    q.push_back(flags);
    push16(q, st_rcv_wnd[s]);
    push16(q, 16'h0000);
    push16(q, 16'h0000);
    if (mss_on) begin
      push16(q, 16'h0204);
      push16(q, cfg_mss[s]);
    end
    if (ws_on) begin
      q.push_back(8'd1);
      q.push_back(8'd3);
      q.push_back(8'd3);
      q.push_back(8'(cfg_wscale[s]));
    end
    if (ts_on) begin
      q.push_back(8'd1);
      q.push_back(8'd1);
      q.push_back(8'd8);
      q.push_back(8'd10);
      push32(q, tsval);
      push32(q, tsecr);
    end
    for (int i = 0; i < f.len; i++) q.push_back(payload_byte(f, i));

    pseudo = longint'(cfg_local_ip[s][31:16]) + cfg_local_ip[s][15:0] + cfg_peer_ip[s][31:16] +
        cfg_peer_ip[s][15:0] + 6 + tcp_len + f.len;
    f.tcp_sum = sum_bytes(q, tcp_start, tcp_len + f.len, pseudo);
    if (!f.order) begin
      q[tcp_start+16] = 8'(~f.tcp_sum >> 8);
      q[tcp_start+17] = 8'(~f.tcp_sum);
    end

    f.bytes = q;
    f.payload_pos = (f.lane4 ? 4 : 0) + tcp_start + tcp_len;
    f.csum_pos = (f.lane4 ? 4 : 0) + tcp_start + 16;
    f.kind        = f.order ? MST_TXE_ORDER : (f.cls == MST_CLASS_HOST ? MST_TXE_HOST :
        (f.cls == MST_CLASS_RETX ? MST_TXE_RETX : MST_TXE_CTRL));
    f.flags = flags;
    f.seq = seq;
    f.ack = ack_on ? ack : 32'd0;
    f.wnd = st_rcv_wnd[s];
    f.tsval = ts_on ? tsval : 32'd0;
  endtask

  // RETRANSMIT BUFFER MODEL
  byte unsigned seg_payload[2048][$];
  int next_handle = 0;
  int desc_delay;
  frame_t prepared;
  frame_t launching;  // the prepared frame being started, kept apart from the next preparation
  bit force_zero_sum = 0;
  int zero_sum_len;
  logic [15:0] zero_sum_target;  // header and pseudo-header sum the payload must balance
  int drops_expected = 0;
  int drops_seen = 0;
  int reset_count = 0;
  int reset_release;
  int first_start_cycles;

  function automatic logic [15:0] payload_sum(input int handle, input int len);
    longint unsigned total = 0;
    for (int i = 0; i < len; i += 2) begin
      total += {seg_payload[handle][i], (i + 1 < len) ? seg_payload[handle][i+1] : 8'd0};
    end
    return fold(total);
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (bld_seg_req && !rst) begin
        int handle;
        int len;
        int resets_before;
        bit found;
        handle = next_handle;
        found = ($urandom_range(0, 19) != 0);
        next_handle = (next_handle + 1) % 2048;
        len = ($urandom_range(0, 7) == 0) ? $urandom_range(1000, 1460) : $urandom_range(1, 200);
        if (force_zero_sum) begin
          len   = zero_sum_len;
          found = 1;
        end
        seg_payload[handle].delete();
        for (int i = 0; i < len; i++) seg_payload[handle].push_back($urandom);
        if (force_zero_sum) begin
          logic [15:0] partial;
          logic [15:0] balance;
          partial = fold(longint'(zero_sum_target) + payload_sum(handle, len - 2));
          balance = 16'hffff - partial;
          seg_payload[handle][len-2] = balance[15:8];
          seg_payload[handle][len-1] = balance[7:0];
        end
        resets_before = reset_count;
        desc_delay = $urandom_range(0, 7);
        repeat (desc_delay) @(posedge clk);
        if (rst || reset_count != resets_before) continue;
        rtb_seg_ack    <= 1'b1;
        rtb_seg_found  <= found;
        rtb_seg_seq    <= $urandom;
        rtb_seg_len    <= len;
        rtb_seg_psum   <= payload_sum(handle, len);
        rtb_seg_flags  <= ($urandom_range(0, 3) == 0 && !force_zero_sum) ? 8'h08 : 8'h00;
        rtb_seg_handle <= handle;
        @(posedge clk);
        rtb_seg_ack <= 1'b0;
        prepared.desc_seq   = rtb_seg_seq;
        prepared.len        = rtb_seg_len;
        prepared.psum       = rtb_seg_psum;
        prepared.desc_flags = rtb_seg_flags;
        prepared.handle     = rtb_seg_handle;
        if (!found) drops_expected++;
      end
    end
  end

  // The buffer is told when a frame prepared from a segment starts or is withdrawn. Checked
  // mid-cycle, because the driver replaces the prepared frame on the edge after a start.
  int seg_starts = 0;
  int seg_cancels = 0;
  function automatic bit from_segment(frame_t f);
    return f != null && !bld_prep_idle && (f.cls == MST_CLASS_RETX || f.cls == MST_CLASS_HOST);
  endfunction

  always @(negedge clk) begin
    if (!rst) begin
      check_eq("segment frame start", bld_seg_start, sch_start && from_segment(launching));
      check_eq("segment frame cancel", bld_seg_cancel,
               sch_prep_cancel && !sch_start && from_segment(prepared));
      if (bld_seg_start) seg_starts++;
      if (bld_seg_cancel) seg_cancels++;
    end
  end

  // payload streams start exactly four cycles after the request
  int pay_handle_q[$];
  int pay_len_q[$];
  int pay_due_q[$];
  int stream_handle = -1;
  int stream_index;
  int stream_len;

  always @(posedge clk) begin
    rtb_pay_valid <= 1'b0;
    rtb_pay_last  <= 1'b0;
    rtb_pay_data  <= 64'hx;
    if (rst) begin
      pay_handle_q.delete();
      pay_len_q.delete();
      pay_due_q.delete();
      stream_handle = -1;
    end else begin
      if (bld_pay_start) begin
        check_eq("payload length", bld_pay_len, prepared_running_len);
        check_eq("payload handle", bld_pay_handle, prepared_running_handle);
        pay_handle_q.push_back(bld_pay_handle);
        pay_len_q.push_back(bld_pay_len);
        pay_due_q.push_back(cycle + 4);
      end
      if (pay_due_q.size() > 0 && pay_due_q[0] == cycle + 1) begin
        if (stream_handle >= 0) fail("payload streams overlap");
        stream_handle = pay_handle_q.pop_front();
        stream_len    = pay_len_q.pop_front();
        stream_index  = 0;
        void'(pay_due_q.pop_front());
      end
      if (stream_handle >= 0) begin
        for (int i = 0; i < 8; i++) begin
          rtb_pay_data[8*i+:8] <= (stream_index + i < stream_len) ?
              seg_payload[stream_handle][stream_index+i] : 8'hx;
        end
        rtb_pay_valid <= 1'b1;
        rtb_pay_last  <= (stream_index + 8 >= stream_len);
        stream_index += 8;
        if (stream_index >= stream_len) stream_handle = -1;
      end
    end
  end

  // RUNNING FRAME BOOKKEEPING
  frame_t started_q[$];  // frames started, in order
  frame_t wire_q[$];  // frames whose first word has been seen
  frame_t end_q[$];  // frames waiting for their transmit event
  int prepared_running_len;
  int prepared_running_handle;
  logic [15:0] tb_ip_id = 0;
  int frame_ids = 0;
  int start_cycle_q[$];
  int order_latency_max = 0;
  int order_latency_min = 1000;
  int other_latency_max = 0;

  task automatic record_start();
    if (rst) begin
      tb_ip_id <= 0;
    end else if (ord_start || sch_start) begin
      frame_t f;
      f = new();
      if (ord_start && sch_start) fail("order and scheduler start together");
      f.id = frame_ids++;
      if (ord_start) begin
        f.order   = 1;
        f.cls     = MST_CLASS_ORDER;
        f.session = ord_start_session;
        f.lane4   = ord_start_lane4;
        f.tag     = ord_start_tag;
        f.tmpl    = ord_start_tmpl;
        f.len     = ord_start_len;
        f.psum    = ord_start_psum;
      end else begin
        f.order                 = 0;
        f.cls                   = launching.cls;
        f.ctrl                  = launching.ctrl;
        f.arp_reply             = launching.arp_reply;
        f.session               = launching.session;
        f.lane4                 = sch_start_lane4;
        f.len                   = launching.len;
        f.psum                  = launching.psum;
        f.desc_seq              = launching.desc_seq;
        f.desc_flags            = launching.desc_flags;
        f.handle                = launching.handle;
        f.arp_ip                = launching.arp_ip;
        f.arp_mac               = launching.arp_mac;
        f.zero_sum              = launching.zero_sum;
        prepared_running_len    = f.len;
        prepared_running_handle = f.handle;
      end
      build_expected(f, ts_clock, tb_ip_id);
      if (!(f.cls == MST_CLASS_CTRL && f.ctrl == MST_CTRL_ARP && !f.order))
        tb_ip_id <= tb_ip_id + 1;
      started_q.push_back(f);
      start_cycle_q.push_back(cycle);
    end
  endtask

  // SND.NXT MODEL
  // SND.NXT moves on the edge that takes the good event of an order or host frame. A frame that
  // reads SND.NXT must start after that edge.
  int inflight_order[SESSIONS];
  int inflight_host[SESSIONS];
  int snd_ready_cycle[SESSIONS];
  int seq_hold_checks = 0;

  always @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SESSIONS; s++) begin
        inflight_order[s] = 0;
        inflight_host[s]  = 0;
      end
    end else begin
      if (bld_txe_valid && (bld_txe_kind == MST_TXE_ORDER || bld_txe_kind == MST_TXE_HOST)) begin
        if (bld_txe_kind == MST_TXE_ORDER) inflight_order[bld_txe_session]--;
        else inflight_host[bld_txe_session]--;
        snd_ready_cycle[bld_txe_session] = cycle + 1;
        if (bld_txe_good) st_snd_nxt[bld_txe_session] <= bld_txe_seq + bld_txe_len;
      end
      if (ord_start || sch_start) begin
        int s;
        bit reads_snd_nxt;
        s = ord_start ? ord_start_session : launching.session;
        reads_snd_nxt = ord_start || !(launching.cls == MST_CLASS_RETX ||
            launching.cls == MST_CLASS_CTRL && (launching.ctrl == MST_CTRL_ARP ||
            launching.ctrl == MST_CTRL_SYN || launching.ctrl == MST_CTRL_SYNACK ||
            launching.ctrl == MST_CTRL_PROBE));
        if (reads_snd_nxt) begin
          seq_hold_checks++;
          checks++;
          if (inflight_host[s] != 0 || (!ord_start && inflight_order[s] != 0) ||
              cycle < snd_ready_cycle[s])
            fail($sformatf("session %0d reads SND.NXT before it moved", s));
        end
        if (ord_start) inflight_order[s]++;
        else if (launching.cls == MST_CLASS_HOST) inflight_host[s]++;
      end
    end
  end

  // WORD STREAM MONITOR
  frame_t cur = null;
  byte unsigned got[$];
  int cur_words;
  bit expect_more = 0;  // a frame is open on the builder output
  int frames_checked = 0;
  int order_frames = 0;
  int aborts_injected = 0;
  int vlan_frames = 0;
  int lane4_frames = 0;
  int ts_frames = 0;
  int zero_sum_frames = 0;
  int early_payload_frames = 0;  // order payload from word 6, first row read at word 4
  int early_one_row_frames = 0;
  int kind_count[8];
  int cls_count[4];

  task automatic compare_frame(frame_t f, bit partial);
    int n = got.size();
    if (!partial) check_eq($sformatf("frame %0d length", f.id), n, f.bytes.size());
    for (int i = 0; i < n && i < f.bytes.size(); i++) begin
      checks++;
      if (got[i] !== f.bytes[i]) begin
        fail($sformatf(
             "frame %0d (order %0d class %0d ctrl %0d lane4 %0d len %0d) byte %0d: got %h expected %h",
             f.id,
             f.order,
             f.cls,
             f.ctrl,
             f.lane4,
             f.len,
             i,
             got[i],
             f.bytes[i]
             ));
        for (int j = i - 10; j < i + 12 && j < n; j++)
        $display("  byte %0d got %h exp %h", j, got[j], f.bytes[j]);
        $display("  payload_pos %0d handle %0d vlan %0d", f.payload_pos, f.handle, f.bytes[12]);
        break;
      end
    end
  endtask

  // Verifies the frame's own checksums the way a receiver does.
  task automatic verify_sums(frame_t f);
    int e = (f.bytes[12] == 8'h81) ? 18 : 14;
    int ihl = 20;
    int tcp_len;
    longint unsigned pseudo;
    if (f.bytes[e-2] != 8'h08 || f.bytes[e-1] != 8'h00) return;
    check_eq("IPv4 header sums to ffff", sum_bytes(got, e, ihl, 0), 16'hffff);
    if (f.order) return;
    tcp_len = {got[e+2], got[e+3]} - 20;
    pseudo = longint'({got[e+12], got[e+13]}) + {got[e+14], got[e+15]} + {got[e+16], got[e+17]} +
        {got[e+18], got[e+19]} + 6 + tcp_len;
    check_eq("TCP segment sums to ffff", sum_bytes(got, e + 20, tcp_len, pseudo), 16'hffff);
    if (f.zero_sum) begin
      check_eq("zero TCP checksum", {got[e+36], got[e+37]}, 16'h0000);
      zero_sum_frames++;
    end
  endtask

  task automatic monitor_step();
    if (rst) begin
      cur = null;
      expect_more = 0;
      got.delete();
    end else begin
      if (expect_more && !bld_valid && !(cur != null && cur.aborted)) begin
        fail("bubble inside a frame");
        expect_more = 0;
      end
      if (bld_valid) begin
        if (bld_first) begin
          int start;
          if (expect_more && !(cur != null && cur.aborted)) fail("first word inside a frame");
          if (started_q.size() == 0) begin
            fail("first word without a start");
          end else begin
            cur   = started_q.pop_front();
            start = start_cycle_q.pop_front();
            check_eq("first word in the start cycle", cycle - start, 0);
            if (cur.order) begin
              if (cycle - start > order_latency_max) order_latency_max = cycle - start;
            end else if (cycle - start > other_latency_max) begin
              other_latency_max = cycle - start;
            end
            check_eq("first word keep", bld_keep, cur.lane4 ? 8'hf0 : 8'hff);
            check_eq("lane4 flag", bld_lane4, cur.lane4);
            check_eq("order flag", bld_order, cur.order);
            if (cur.order) begin
              check_eq("tag", bld_tag, cur.tag);
              check_eq("payload position", bld_payload_pos, cur.payload_pos);
              check_eq("checksum position", bld_csum_pos, cur.csum_pos);
            end
            wire_q.push_back(cur);
          end
          got.delete();
          cur_words   = 0;
          expect_more = 1;
        end else if (!expect_more) begin
          fail("word outside a frame");
        end
        if (cur != null && expect_more) begin
          for (int lane = 0; lane < 8; lane++) begin
            if (bld_keep[lane]) got.push_back(bld_data[8*lane+:8]);
          end
          if (!bld_first && !bld_last) check_eq("middle word keep", bld_keep, 8'hff);
          if (!bld_first) check_eq("keep contiguous", (bld_keep + 8'd1) & bld_keep, 0);
          cur_words++;
          if (bld_last) begin
            if (!cur.aborted) begin
              compare_frame(cur, 0);
              verify_sums(cur);
              if (cur.order) check_eq("order TCP sum", bld_tcp_sum, cur.tcp_sum);
              frames_checked++;
              if (cur.order) order_frames++;
              if (cur.order && cur.len != 0 && cur.payload_pos / 8 == 6) begin
                early_payload_frames++;
                if (cur.len <= 32) early_one_row_frames++;
              end
              cls_count[cur.cls]++;
              if (cur.lane4) lane4_frames++;
              if (cur.bytes[12] == 8'h81) vlan_frames++;
              if (!cur.order && cur.cls == MST_CLASS_CTRL) kind_count[cur.arp_reply?7 : cur.ctrl]++;
            end
            expect_more = 0;
          end
        end
      end
    end
  endtask

  // PATCHER MODEL
  // Words reach the patch point pt_latency cycles after the builder, or in the same cycle for a
  // latency of 0 as in the design. The plan picks order frames to abort at a word or in the
  // cycle after their last word, and the rest of a frame aborted inside is squashed.
  localparam integer PLANNED_FRAMES = 20000;
  localparam integer LATE_ABORT = 100;  // plan value for the cycle after the last word
  int abort_plan[PLANNED_FRAMES];
  logic [PT_LATENCY-1:0] pipe_valid;
  logic [PT_LATENCY-1:0] pipe_last;
  logic [PT_LATENCY-1:0] pipe_first;
  logic [PT_LATENCY-1:0] pipe_order;
  int pipe_id[PT_LATENCY];
  int bld_frame_id = -1;
  int pt_count;  // words of the frame at the patch point already passed
  int squash_id = -1;
  logic late_check = 0;  // an order frame is in the cycle after its last word
  int late_id;
  frame_t pt_frame;
  int pt_stage;
  int late_aborts = 0;
  int first_aborts = 0;
  wire [31:0] incoming_id = (bld_valid && bld_first) ? bld_frame_id + 1 : bld_frame_id;
  wire pt_first = (pt_latency == 0) ? bld_first : pipe_first[pt_stage];
  wire pt_order = (pt_latency == 0) ? bld_order : pipe_order[pt_stage];
  wire [31:0] pt_id = (pt_latency == 0) ? incoming_id : pipe_id[pt_stage];
  wire [31:0] pt_word = pt_first ? 0 : pt_count;
  wire pt_abort_inside = pt_valid && pt_order && abort_plan[pt_id%PLANNED_FRAMES] == pt_word;
  wire pt_abort_late = late_check && abort_plan[late_id%PLANNED_FRAMES] == LATE_ABORT;

  assign pt_valid = (pt_latency == 0) ? bld_valid : pipe_valid[pt_stage];
  assign pt_last  = (pt_latency == 0) ? bld_last : pipe_last[pt_stage];
  assign pt_abort = pt_abort_inside || pt_abort_late;

  initial begin
    void'($value$plusargs("pt_latency=%d", pt_latency));
    if (pt_latency < 0 || pt_latency > PT_LATENCY)
      $fatal(1, "pt_latency %0d out of range", pt_latency);
    pt_stage = (pt_latency == 0) ? 0 : pt_latency - 1;
    for (int i = 0; i < PLANNED_FRAMES; i++) begin
      abort_plan[i] = -1;
      if ($urandom_range(0, 5) == 0) begin
        abort_plan[i] = ($urandom_range(0, 3) == 0) ? LATE_ABORT : $urandom_range(0, 7);
      end
    end
  end

  task automatic patcher_step();
    if (rst) begin
      pipe_valid <= '0;
      pipe_last  <= '0;
      pipe_first <= '0;
      pipe_order <= '0;
      squash_id  <= -1;
      late_check <= 0;
      end_q.delete();
    end else begin
      if (bld_valid && bld_first) bld_frame_id <= bld_frame_id + 1;
      pipe_valid[0] <= bld_valid && incoming_id != squash_id &&
          !(pt_abort_inside && incoming_id == pt_id);
      pipe_last[0] <= bld_last;
      pipe_first[0] <= bld_first;
      pipe_order[0] <= bld_order;
      pipe_id[0] <= incoming_id;
      for (int i = 1; i < PT_LATENCY; i++) begin
        pipe_valid[i] <= pipe_valid[i-1] && !(pt_abort_inside && pipe_id[i-1] == pt_id);
        pipe_last[i]  <= pipe_last[i-1];
        pipe_first[i] <= pipe_first[i-1];
        pipe_order[i] <= pipe_order[i-1];
        pipe_id[i]    <= pipe_id[i-1];
      end
      if (pt_valid) begin
        if (pt_first) begin
          pt_frame = wire_q.pop_front();
          pt_payload_sum = pt_frame.psum;
        end
        pt_count <= pt_word + 1;
      end
      late_check <= pt_valid && pt_last && pt_order && !pt_abort_inside;
      late_id    <= pt_id;
      if (pt_abort_inside) begin
        squash_id <= pt_id;
        pt_frame.aborted = 1;
        aborts_injected++;
        if (pt_first) first_aborts++;
        if (cur == pt_frame) compare_frame(cur, 1);
        end_q.push_back(pt_frame);
      end else if (pt_abort_late) begin
        pt_frame.aborted = 1;
        aborts_injected++;
        late_aborts++;
        end_q.push_back(pt_frame);
      end else if (late_check || pt_valid && pt_last && !pt_order) begin
        end_q.push_back(pt_frame);
      end
    end
  endtask

  // TRANSMIT EVENT CHECK
  logic pt_end_previous;
  int blocked_q[$];
  int events_checked = 0;
  int blocked_seen = 0;

  task automatic event_step();
    if (rst) begin
      pt_end_previous <= 0;
      blocked_q.delete();
    end else begin
      pt_end_previous <= pt_abort_inside || late_check || (pt_valid && pt_last && !pt_order);
      if (pt_end_previous && !(bld_txe_valid && bld_txe_kind != MST_TXE_BLOCKED)) begin
        fail("no transmit event on the edge after the frame end");
      end
      if (bld_txe_valid && bld_txe_kind == MST_TXE_BLOCKED) begin
        blocked_seen++;
        if (blocked_q.size() == 0) fail("unexpected BLOCKED event");
        else check_eq("blocked session", bld_txe_session, blocked_q.pop_front());
      end else if (bld_txe_valid) begin
        if (end_q.size() == 0) begin
          fail("transmit event without a frame");
        end else begin
          frame_t f;
          f = end_q.pop_front();
          events_checked++;
          check_eq("event session", bld_txe_session, f.session);
          check_eq("event kind", bld_txe_kind, f.kind);
          check_eq("event good", bld_txe_good, !f.aborted);
          if (!f.order && f.cls == MST_CLASS_CTRL) check_eq("event ctrl", bld_txe_ctrl, f.ctrl);
          if (!f.aborted) begin
            check_eq("event flags", bld_txe_flags, f.flags);
            check_eq("event seq", bld_txe_seq, f.seq);
            check_eq("event len", bld_txe_len, f.len);
            check_eq("event ack", bld_txe_ack, f.ack);
            check_eq("event window", bld_txe_wnd, f.wnd);
            check_eq("event tsval", bld_txe_tsval, f.tsval);
            check_eq("event payload sum", bld_txe_psum, f.psum);
          end
        end
      end
    end
  endtask

  // One process runs the models in order, so a first word of the start cycle is matched to its
  // start and seen by the patcher model at a latency of 0.
  always @(posedge clk) begin
    record_start();
    monitor_step();
    patcher_step();
    event_step();
  end

  // DRIVER TASKS
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits for a cycle in which a start registered on the next edge is allowed.
  task automatic wait_free();
    while (!(bld_free && !ord_start && !sch_start)) @(posedge clk);
  endtask

  task automatic start_order(input int s, input bit lane4);
    int tmpl = $urandom_range(0, 7);
    int len = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 256) : $urandom_range(1, 64);
    longint unsigned total = 0;
    for (int i = 0; i < len; i += 2) begin
      total += {tpl_bytes[s][tmpl][i], (i + 1 < len) ? tpl_bytes[s][tmpl][i+1] : 8'd0};
    end
    wait_free();
    ord_start         <= 1;
    ord_start_session <= s;
    ord_start_tag     <= $urandom;
    ord_start_tmpl    <= tmpl;
    ord_start_len     <= len;
    ord_start_psum    <= fold(total);
    ord_start_lane4   <= lane4;
    @(posedge clk);
    ord_start <= 0;
  endtask

  // Prepares one frame. Returns 0 when the buffer found no segment.
  task automatic prepare(input int cls, input int s, input int ctrl, input bit arp_reply,
                         output bit ready);
    prepared           = new();
    prepared.cls       = cls;
    prepared.ctrl      = ctrl;
    prepared.session   = s;
    prepared.arp_reply = arp_reply;
    prepared.len       = 0;
    prepared.psum      = 0;
    prepared.zero_sum  = force_zero_sum;
    if (arp_reply) begin
      while (bld_arp_reply_pending) @(posedge clk);
      prepared.arp_ip  = $urandom;
      prepared.arp_mac = {$urandom, $urandom};
      prs_arp_req_valid   <= 1;
      prs_arp_req_session <= s;
      prs_arp_req_ip      <= prepared.arp_ip;
      prs_arp_req_mac     <= prepared.arp_mac;
      @(posedge clk);
      prs_arp_req_valid <= 0;
      // a request that arrives while one is pending is dropped
      prs_arp_req_valid <= 1;
      prs_arp_req_ip    <= ~prepared.arp_ip;
      @(posedge clk);
      prs_arp_req_valid <= 0;
    end
    while (!bld_prep_idle) @(posedge clk);
    sch_prep_stb       <= 1;
    sch_prep_class     <= cls;
    sch_prep_session   <= s;
    sch_prep_ctrl      <= ctrl;
    sch_prep_arp_reply <= arp_reply;
    @(posedge clk);
    sch_prep_stb <= 0;
    @(posedge clk);
    while (!bld_prep_ready && !bld_prep_drop) @(posedge clk);
    ready = bld_prep_ready;
    if (bld_prep_drop) drops_seen++;
  endtask

  task automatic start_prepared(input bit lane4);
    launching = prepared;
    while (!(bld_free && bld_prep_ready && !ord_start && !sch_start)) @(posedge clk);
    sch_start       <= 1;
    sch_start_lane4 <= lane4;
    @(posedge clk);
    sch_start <= 0;
  endtask

  task automatic random_frame();
    int s = $urandom_range(0, SESSIONS - 1);
    bit lane4 = $urandom_range(0, 1);
    int pick = $urandom_range(0, 99);
    bit ready;
    randomize_state(s);
    // the negotiated option can change just before a frame of the session starts
    if ($urandom_range(0, 3) == 0) st_ts_on[s] <= !st_ts_on[s];
    if (pick < 40) begin
      start_order(s, lane4);
    end else begin
      int cls = (pick < 70) ? MST_CLASS_CTRL : (pick < 85 ? MST_CLASS_RETX : MST_CLASS_HOST);
      int ctrl = $urandom_range(0, 7);
      bit arp_reply = (cls == MST_CLASS_CTRL && ctrl == MST_CTRL_ARP && $urandom_range(0, 1));
      prepare(cls, s, ctrl, arp_reply, ready);
      if (!ready) return;
      if ($urandom_range(0, 29) == 0) begin
        // a prepared frame can be withdrawn
        sch_prep_cancel <= 1;
        @(posedge clk);
        sch_prep_cancel <= 0;
        @(posedge clk);
        check_eq("idle after cancel", bld_prep_idle, 1);
        return;
      end
      start_prepared(lane4);
    end
    if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(1, 4));
  endtask

  // The scheduler decides a cancel on a ready builder and registers it, and on that edge an order
  // frame of the same session starts. The sequence hold then masks bld_prep_ready in the cancel
  // cycle, and the builder must still leave its prepared state and unpin the segment.
  int held_cancels = 0;

  task automatic cancel_under_hold(input int cls, input int s, input bit lane4);
    bit ready;
    bit ready_at_decision;
    randomize_state(s);
    @(posedge clk);
    do prepare(cls, s, MST_CTRL_ACK, 0, ready); while (!ready);
    start_order(s, lane4);
    ready_at_decision = bld_prep_ready;
    sch_prep_cancel <= 1;
    @(posedge clk);
    sch_prep_cancel <= 0;
    check_eq("ready when the cancel was decided", ready_at_decision, 1);
    check_eq("ready masked by the hold in the cancel cycle", bld_prep_ready, 0);
    if (ready_at_decision && !bld_prep_ready) held_cancels++;
    @(posedge clk);
    check_eq("idle after a cancel under the hold", bld_prep_idle, 1);
  endtask

  task automatic drain_all();
    int guard = 0;
    while ((started_q.size() != 0 || wire_q.size() != 0 || end_q.size() != 0 || !bld_free ||
            blocked_q.size() != 0) && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(8);
  endtask

  task automatic configure_all();
    cfg_local_mac <= {$urandom, $urandom};
    for (int e = 0; e < ARP_ENTRIES; e++) begin
      arp_mac[e]   <= {$urandom, $urandom};
      arp_valid[e] <= $urandom_range(0, 5) != 0;
    end
    for (int s = 0; s < SESSIONS; s++) begin
      randomize_config(s);
      randomize_state(s);
    end
    wait_cycles(CACHE_SETTLE);
  endtask

  // BLOCKED EVENT SOURCE
  bit blocked_on = 0;
  always @(posedge clk) begin
    sch_blk_valid <= 0;
    if (!rst && blocked_on && bld_blk_ready && !sch_blk_valid && $urandom_range(0, 40) == 0) begin
      int s;
      s = $urandom_range(0, SESSIONS - 1);
      sch_blk_valid   <= 1;
      sch_blk_session <= s;
      blocked_q.push_back(s);
    end
  end

  // The TCP sum of a host segment on session s without its payload, for the zero-sum case.
  task automatic zero_sum_frame(input int s);
    frame_t probe = new();
    bit ready;
    drain_all();
    ts_hold = 1;
    randomize_state(s);
    @(posedge clk);
    probe.order = 0;
    probe.cls = MST_CLASS_HOST;
    probe.session = s;
    probe.len = 0;
    probe.desc_flags = 8'h00;
    zero_sum_len = 2 * $urandom_range(8, 60);
    // the pseudo-header counts the payload length
    build_expected(probe, ts_clock, tb_ip_id);
    zero_sum_target = fold(longint'(probe.tcp_sum) + zero_sum_len);
    // the IPv4 header is balanced to ffff through the local address
    begin
      logic [15:0] other;
      logic [15:0] total_len = 16'(20 + probe.bytes.size() - (cfg_vlan_on[s] ? 38 : 34) + zero_sum_len);
      cfg_local_ip[s][15:0] = 0;
      other = fold(longint'(16'h4500) + total_len + tb_ip_id + 16'h4000 + 16'h4006 +
                   cfg_local_ip[s][31:16] + cfg_peer_ip[s][31:16] + cfg_peer_ip[s][15:0]);
      cfg_local_ip[s][15:0] = 16'hffff - other;
    end
    build_expected(probe, ts_clock, tb_ip_id);
    zero_sum_target = fold(longint'(probe.tcp_sum) + zero_sum_len);
    force_zero_sum  = 1;
    prepare(MST_CLASS_HOST, s, 0, 0, ready);
    force_zero_sum = 0;
    // the descriptor model set the flags randomly, so only flag-free segments are balanced
    if (ready) start_prepared($urandom_range(0, 1));
    drain_all();
    ts_hold = 0;
  endtask

  // RESET IN MID-TRAFFIC
  task automatic reset_pulse();
    reset_count++;
    rst <= 1;
    ord_start <= 0;
    sch_start <= 0;
    sch_prep_stb <= 0;
    wait_cycles(3);
    started_q.delete();
    wire_q.delete();
    start_cycle_q.delete();
    rst <= 0;
  endtask

  // MAIN SEQUENCE
  initial begin
    bit ready;
    for (int s = 0; s < SESSIONS; s++) begin
      for (int t = 0; t < MST_TMPLS; t++) begin
        for (int i = 0; i < MST_PAYLOAD_MAX; i++) tpl_bytes[s][t][i] = $urandom;
      end
    end
    configure_all();
    wait_cycles(4);
    rst <= 0;
    wait_cycles(CACHE_SETTLE);

    // every control kind on both lanes, all sessions configured at random
    for (int ctrl = 0; ctrl < MST_CTRL_KINDS; ctrl++) begin
      for (int lane = 0; lane < 2; lane++) begin
        int s;
        s = $urandom_range(0, SESSIONS - 1);
        randomize_state(s);
        @(posedge clk);
        prepare(MST_CLASS_CTRL, s, ctrl, 0, ready);
        start_prepared(lane);
        prepare(MST_CLASS_CTRL, s, MST_CTRL_ARP, 1, ready);
        start_prepared(lane);
      end
    end
    drain_all();

    // the three reset forms on both lanes, with the SEQ field across its wrap
    for (int form = 0; form < 3; form++) begin
      for (int lane = 0; lane < 2; lane++) begin
        int s;
        s = $urandom_range(0, SESSIONS - 1);
        randomize_state(s);
        st_rst_reply[s] <= (form != 0);
        st_rst_ack_form[s] <= (form == 2);
        st_rst_seq[s] <= lane ? 32'hffff_ffff : $urandom;
        @(posedge clk);
        prepare(MST_CLASS_CTRL, s, MST_CTRL_RST, 0, ready);
        start_prepared(lane);
      end
    end
    drain_all();

    // random traffic in four configuration rounds
    blocked_on = 1;
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < FRAMES / 4; n++) random_frame();
      drain_all();
      if (round == 1) begin
        // reset while frames stream, then an access on the first cycle after it
        fork
          begin
            for (int n = 0; n < 20; n++) random_frame();
          end
          begin
            wait_cycles($urandom_range(20, 60));
          end
        join_any
        disable fork;
        reset_pulse();
        ord_start <= 0;
        sch_start <= 0;
        sch_prep_stb <= 0;
        sch_prep_cancel <= 0;
        prs_arp_req_valid <= 0;
        check_eq("builder idle after reset", bld_prep_idle, 1);
        check_eq("a start is allowed on the first cycle after reset", bld_free, 1);
        reset_release = cycle;
        prepare(MST_CLASS_CTRL, 3, MST_CTRL_ACK, 0, ready);
        check_eq("preparation taken on the first cycle after reset", cycle - reset_release, 2);
        start_order($urandom_range(0, SESSIONS - 1), 0);
        first_start_cycles = cycle - reset_release;
        check_eq("order start right after the preparation", first_start_cycles, 3);
        start_prepared(1);
        drain_all();
      end
      blocked_on = 0;
      drain_all();
      configure_all();
      blocked_on = 1;
    end
    blocked_on = 0;

    // checksums that sum to ffff
    for (int n = 0; n < 6; n++) zero_sum_frame($urandom_range(0, SESSIONS - 1));
    drain_all();

    // cancels that meet the sequence hold of an order of their session
    for (int lane = 0; lane < 2; lane++) begin
      cancel_under_hold(MST_CLASS_CTRL, $urandom_range(0, SESSIONS - 1), lane);
      cancel_under_hold(MST_CLASS_RETX, $urandom_range(0, SESSIONS - 1), lane);
      cancel_under_hold(MST_CLASS_HOST, $urandom_range(0, SESSIONS - 1), lane);
    end
    drain_all();
    check_eq("cancels under the hold", held_cancels, 6);
    check_eq("descriptor drops seen", drops_seen, drops_expected);
    if (wscale_omitted == 0) fail("no SYN or SYN-ACK without the window scale option");
    if (fin_retransmits == 0) fail("no retransmitted FIN");
    if (fin_first_closing == 0) fail("no first FIN in FIN-WAIT-1 or LAST-ACK");
    for (int form = 0; form < 3; form++) if (rst_forms[form] < 2) fail("a reset form was not sent");
    if (late_aborts == 0) fail("no abort in the cycle after the last word");
    if (pt_latency == 0 && first_aborts == 0) fail("no abort on the first word");
    if (zero_sum_frames == 0) fail("no zero-checksum frame was sent");
    if (early_one_row_frames == 0) fail("no one-row order payload from word 6");
    if (seg_starts == 0 || seg_cancels == 0) fail("no segment frame start or cancel reported");
    if (started_q.size() != 0 || end_q.size() != 0) fail("frames left unfinished");
    $display(
        "frames %0d (orders %0d, ctrl %0d, retx %0d, host %0d), lane4 %0d, vlan %0d, aborted %0d",
        frames_checked, order_frames, cls_count[MST_CLASS_CTRL], cls_count[MST_CLASS_RETX],
        cls_count[MST_CLASS_HOST], lane4_frames, vlan_frames, aborts_injected);
    $display("control kinds sent: %p, zero-sum frames %0d, events %0d, blocked %0d", kind_count,
             zero_sum_frames, events_checked, blocked_seen);
    $display("start to first word: orders %0d cycle(s), other frames %0d cycle(s)",
             order_latency_max, other_latency_max);
    $display("aborts after the last word %0d, on the first word %0d, FIN retransmits %0d, first FINs after a close %0d",
             late_aborts, first_aborts, fin_retransmits, fin_first_closing);
    $display("SYN and SYN-ACK without window scale %0d", wscale_omitted);
    $display("order payloads from word 6 %0d, of one row %0d", early_payload_frames,
             early_one_row_frames);
    $display("segment frames started %0d, cancelled %0d", seg_starts, seg_cancels);
    $display("resets: abort form %0d, SEQ=SEG.ACK %0d, SEQ 0 with ACK %0d", rst_forms[0],
             rst_forms[1], rst_forms[2]);
    $display("first order start after reset: %0d cycles, SND.NXT order checks %0d", first_start_cycles,
             seq_hold_checks);
    if (errors == 0) $display("PASS tb_mst_frame_builder: %0d checks", checks);
    else $fatal(1, "FAIL tb_mst_frame_builder: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
