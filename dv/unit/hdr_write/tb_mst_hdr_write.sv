// Unit test of the edge from which a frame's first two words follow a register write.
`timescale 1ns / 1ps

module tb_mst_hdr_write;

  `include "mst_defs.vh"

  localparam int SESSIONS = 64;
  localparam int SESSION = 5;
  localparam int WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_bus = 1'b1;
  always #1.28 clk = ~clk;

  int errors = 0;
  int checks = 0;

  // REGISTER FRONT END
  logic [19:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = 4'hf;
  logic s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  logic s_axil_bready = 1'b1;
  logic [19:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b1;
  wire reg_req;
  wire reg_we;
  wire [19:0] reg_addr;
  wire [31:0] reg_wdata;
  wire [3:0] reg_wstrb;
  wire reg_sel_arp;
  wire reg_sel_session;
  wire reg_sel_command;
  wire reg_sel_template;
  wire reg_sel_counter;
  wire reg_sel_trace;
  wire reg_sel_dma;
  wire arp_reg_ack;
  wire [31:0] arp_reg_rdata;
  wire arp_reg_err;
  wire session_reg_ack;
  wire [31:0] session_reg_rdata;
  wire session_reg_err;
  logic command_reg_ack = 1'b0;
  logic [31:0] command_reg_rdata = '0;
  logic command_reg_err = 1'b0;
  logic template_reg_ack = 1'b0;
  logic [31:0] template_reg_rdata = '0;
  logic template_reg_err = 1'b0;
  logic counter_reg_ack = 1'b0;
  logic [31:0] counter_reg_rdata = '0;
  logic counter_reg_err = 1'b0;
  logic trace_reg_ack = 1'b0;
  logic [31:0] trace_reg_rdata = '0;
  logic [31:0] hsc_st_segments = 32'd0;
  logic [31:0] hsc_st_bytes = 32'd0;
  logic [31:0] hsc_st_descriptors = 32'd0;
  logic trace_reg_err = 1'b0;
  logic dma_reg_ack = 1'b0;
  logic [31:0] dma_reg_rdata = '0;
  logic dma_reg_err = 1'b0;
  wire cfg_tx_enable;
  wire cfg_rx_enable;
  wire [47:0] cfg_local_mac;
  wire [127:0] cfg_iss_key;
  wire [31:0] cfg_local_ip;
  wire [15:0] cfg_tick_cycles;
  wire [15:0] cfg_ts_prescale;
  wire [31:0] cfg_rto_init;
  wire [31:0] cfg_rto_min;
  wire [31:0] cfg_rto_max;
  wire [31:0] cfg_delack_ticks;
  wire [31:0] cfg_keepalive_idle;
  wire [31:0] cfg_msl_ticks;
  wire [3:0] cfg_syn_retries;
  wire [7:0] cfg_starve_limit;
  wire [11:0] cfg_order_reserve;
  wire [15:0] cfg_thr_tick_cycles;
  wire [63:0] cycle_count;
  logic [15:0] irq_cause = '0;
  wire irq;

  wire reg_sel_rx;
  logic rx_reg_ack = 1'b0;
  logic [31:0] rx_reg_rdata = '0;
  logic rx_reg_err = 1'b0;

  mst_axil_regs u_regs (.*);

  // SESSION TABLE
  logic [SESSIONS-1:0] eng_closed = '1;
  wire [5:0] stb_status_session;
  logic [3:0] eng_st_state = '0;
  logic [31:0] eng_st_snd_una = '0;
  logic [31:0] eng_st_rcv_nxt = '0;
  logic [31:0] eng_st_snd_wnd = '0;
  logic [31:0] eng_st_cwnd = '0;
  logic [31:0] eng_st_srtt = '0;
  logic [31:0] eng_st_rto = '0;
  logic [15:0] sms_st_mss = '0;
  logic [5:0] eng_stb_session = '0;
  wire [23:0] stb_eng_quota;
  wire [15:0] stb_eng_mss;
  wire [3:0] stb_eng_wscale;
  wire stb_eng_ts_offer;
  logic [5:0] eng_tuple_session = '0;
  wire [31:0] stb_tuple_peer_ip;
  wire [15:0] stb_tuple_peer_port;
  wire [15:0] stb_tuple_local_port;
  logic prs_arp_valid = 1'b0;
  logic [31:0] prs_arp_ip = '0;
  logic [47:0] prs_arp_mac = '0;
  wire stb_cam_wr_valid;
  wire [5:0] stb_cam_wr_index;
  wire stb_cam_wr_valid_bit;
  wire [31:0] stb_cam_wr_peer_ip;
  wire [15:0] stb_cam_wr_peer_port;
  wire [15:0] stb_cam_wr_local_port;
  wire [SESSIONS-1:0] stb_spec_mode;
  wire [SESSIONS-1:0] stb_vlan_on_vec;
  wire [SESSIONS*16-1:0] stb_vlan_tci_vec;
  wire [SESSIONS*8-1:0] stb_hop_match;
  wire [7:0] stb_arp_valid;
  wire [383:0] stb_arp_mac;
  wire [5:0] bld_stb_session;
  wire [31:0] stb_local_ip;
  wire [31:0] stb_peer_ip;
  wire [15:0] stb_local_port;
  wire [15:0] stb_peer_port;
  wire [15:0] stb_ip_sum;
  wire [15:0] stb_tcp_sum;
  wire [15:0] stb_mss;
  wire [3:0] stb_wscale;
  wire stb_ts_offer;

  wire [11:0] stb_cam_wr_vlan_id;

  // Throttle registers, which this test does not write
  wire thr_wr_valid;
  wire [5:0] thr_wr_session;
  wire [1:0] thr_wr_sel;
  wire [15:0] thr_wr_data;
  wire [5:0] thr_rd_session;
  logic thr_rd_en = 1'b0;
  logic thr_rd_host = 1'b0;
  logic [9:0] thr_rd_burst = MST_THR_BURST_RESET;
  logic [15:0] thr_rd_period = MST_THR_PERIOD_RESET;
  logic [9:0] thr_rd_tokens = '0;

  mst_session_table u_table (.*);

  // FRAME BUILDER
  logic [31:0] ts_clock = '0;
  logic ord_start = 1'b0;
  logic [1:0] ord_start_tag = '0;
  logic [5:0] ord_start_session = '0;
  logic [2:0] ord_start_tmpl = '0;
  logic [8:0] ord_start_len = '0;
  logic [15:0] ord_start_psum = '0;
  logic ord_start_lane4 = 1'b0;
  logic sch_prep_stb = 1'b0;
  logic [1:0] sch_prep_class = MST_CLASS_CTRL;
  logic [5:0] sch_prep_session = 6'(SESSION);
  logic [2:0] sch_prep_ctrl = 3'(MST_CTRL_ACK);
  logic sch_prep_arp_reply = 1'b0;
  logic sch_prep_cancel = 1'b0;
  logic sch_start = 1'b0;
  logic sch_start_lane4 = 1'b0;
  wire bld_prep_idle;
  wire bld_prep_ready;
  wire bld_prep_drop;
  wire bld_free;
  wire bld_arp_reply_pending;
  logic sch_blk_valid = 1'b0;
  logic [5:0] sch_blk_session = '0;
  wire bld_blk_ready;
  wire bld_tpl_rd_req;
  wire bld_tpl_rd_en;
  wire [11:0] bld_tpl_rd_addr;
  logic [255:0] tpl_rd_data = '0;
  wire [5:0] bld_sqa_session;
  logic [31:0] sqa_snd_nxt = 32'h1000;
  wire [5:0] bld_eng_session;
  logic [31:0] eng_rcv_nxt = 32'h2000;
  logic [15:0] eng_rcv_wnd = 16'hffff;
  logic [31:0] eng_ts_recent = '0;
  logic eng_ts_on = 1'b0;
  logic [SESSIONS-1:0] eng_ts_on_vec = '0;
  logic [31:0] eng_snd_una = 32'h1000;
  logic [3:0] eng_state = MST_STATE_ESTABLISHED;
  logic [31:0] eng_iss = '0;
  logic [15:0] eng_mss = 16'd1460;
  logic eng_fin_sent = 1'b0;
  logic eng_snd_wscale_ok = 1'b0;
  logic eng_rst_reply = 1'b0;
  logic eng_rst_ack_form = 1'b0;
  logic [31:0] eng_rst_seq = '0;
  wire bld_seg_req;
  wire [5:0] bld_seg_session;
  wire bld_seg_kind;
  logic rtb_seg_ack = 1'b0;
  logic rtb_seg_found = 1'b0;
  logic [31:0] rtb_seg_seq = '0;
  logic [10:0] rtb_seg_len = '0;
  logic [15:0] rtb_seg_psum = '0;
  logic [7:0] rtb_seg_flags = '0;
  logic [10:0] rtb_seg_handle = '0;
  wire bld_seg_start;
  wire bld_seg_cancel;
  wire bld_pay_start;
  wire [10:0] bld_pay_handle;
  wire [10:0] bld_pay_len;
  logic rtb_pay_valid = 1'b0;
  logic [63:0] rtb_pay_data = '0;
  logic rtb_pay_last = 1'b0;
  logic prs_arp_req_valid = 1'b0;
  logic [5:0] prs_arp_req_session = '0;
  logic [31:0] prs_arp_req_ip = '0;
  logic [47:0] prs_arp_req_mac = '0;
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
  wire pt_valid = bld_valid;  // the patch point adds no register
  wire pt_last = bld_last;
  logic pt_abort = 1'b0;
  logic [15:0] pt_payload_sum = '0;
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

  // no reset replies
  logic sch_prep_rst_reply = 1'b0;
  logic [47:0] rsp_mac = '0;
  logic rsp_vlan = 1'b0;
  logic [15:0] rsp_tci = '0;
  logic [31:0] rsp_ip = '0;
  logic [15:0] rsp_peer_port = '0;
  logic [15:0] rsp_local_port = '0;
  logic [31:0] rsp_seq = '0;
  logic [31:0] rsp_ack = '0;
  logic [7:0] rsp_flags = '0;
  logic [15:0] rsp_ip_sum = '0;
  logic [15:0] rsp_tcp_sum = '0;
  wire bld_rsp_done;

  mst_frame_builder u_builder (.*);

  // EDGE COUNT AND MONITORS
  // Signals are sampled on each edge before it takes effect. The start word of a frame whose
  // first word is presented in the cycle before edge n leaves on edge n. BVALID sampled high
  // first on edge n was raised on edge n - 1.
  int edge_no = 0;
  int start_edge = -1;
  int words_seen = 0;
  localparam int CAPTURE_WORDS = 8;
  logic [63:0] frame_words[CAPTURE_WORDS];
  int frame_len;
  int response_edge = -1;
  logic bvalid_seen = 1'b0;

  always @(posedge clk) begin
    edge_no++;
    if (edge_no > WATCHDOG) $fatal(1, "watchdog: %0d edges", edge_no);
    if (bld_valid && bld_first) begin
      start_edge = edge_no;
      foreach (frame_words[i]) frame_words[i] = '0;
      frame_words[0] = bld_data;
      words_seen = 1;
    end else if (bld_valid && words_seen > 0 && words_seen < CAPTURE_WORDS) begin
      frame_words[words_seen] = bld_data;
      words_seen++;
      if (bld_last) words_seen = CAPTURE_WORDS;
    end
    if (s_axil_bvalid && !bvalid_seen) response_edge = edge_no - 1;
    bvalid_seen = s_axil_bvalid;
  end

  // REFERENCE OF THE WRITTEN REGISTERS
  logic [31:0] ref_arp_ip[8];
  logic [47:0] ref_arp_mac[8];
  logic [7:0] ref_arp_valid = '0;
  logic [31:0] ref_peer_ip = '0;
  logic [31:0] ref_next_hop = '0;
  logic [16:0] ref_vlan = '0;
  logic [47:0] ref_local_mac = '0;
  // low MAC words staged until their high word is written
  logic ref_local_staged = 1'b0;
  logic [31:0] ref_local_staged_word = '0;
  logic [7:0] ref_arp_staged = '0;
  logic [31:0] ref_arp_staged_word[8];
  logic [31:0] ref_local_ip = '0;
  logic [31:0] ref_ports = '0;

  function automatic logic [47:0] ref_peer_mac();
    logic [31:0] hop = (ref_next_hop == 0) ? ref_peer_ip : ref_next_hop;
    for (int e = 0; e < 8; e++) if (ref_arp_valid[e] && ref_arp_ip[e] == hop) return ref_arp_mac[e];
    return 48'd0;
  endfunction

  // Destination MAC, source MAC and the next four bytes of a lane-0 start, and the IPv4
  // source address above them.
  function automatic logic [191:0] expected_words();
    byte unsigned b[16];
    logic [47:0] dst = ref_peer_mac();
    logic [191:0] words;
    for (int i = 0; i < 6; i++) b[i] = dst[47-8*i-:8];
    for (int i = 0; i < 6; i++) b[6+i] = ref_local_mac[47-8*i-:8];
    if (ref_vlan[16]) begin
      b[12] = 8'h81;
      b[13] = 8'h00;
      b[14] = ref_vlan[15:8];
      b[15] = ref_vlan[7:0];
    end else begin
      b[12] = 8'h08;
      b[13] = 8'h00;
      b[14] = 8'h45;
      b[15] = 8'h00;
    end
    for (int i = 0; i < 16; i++) words[8*i+:8] = b[i];
    words[159:128] = ref_local_ip;
    words[191:160] = {ref_ports[15:0], ref_ports[31:16]};
    return words;
  endfunction

  function automatic int unsigned fold(input int unsigned total);
    while (total >> 16) total = (total & 32'hffff) + (total >> 16);
    return total;
  endfunction

  // The same fields of the captured frame. The IPv4 and TCP checksums must verify.
  function automatic logic [191:0] seen_words(output bit ip_sum_ok, output bit tcp_sum_ok);
    byte unsigned b[CAPTURE_WORDS*8];
    int ip = 14;
    int tcp_len;
    int unsigned total = 0;
    logic [191:0] words;
    for (int i = 0; i < CAPTURE_WORDS * 8; i++) b[i] = frame_words[i/8][8*(i%8)+:8];
    if ({b[12], b[13]} == 16'h8100) ip = 18;
    for (int i = 0; i < 16; i++) words[8*i+:8] = b[i];
    words[159:128] = {b[ip+12], b[ip+13], b[ip+14], b[ip+15]};
    words[191:160] = {b[ip+20], b[ip+21], b[ip+22], b[ip+23]};
    for (int i = 0; i < 20; i += 2) total += {b[ip+i], b[ip+i+1]};
    ip_sum_ok = fold(total) == 32'hffff;
    // pseudo-header, then the segment
    tcp_len = {b[ip+2], b[ip+3]} - 20;
    total = {b[ip+12], b[ip+13]} + {b[ip+14], b[ip+15]} + {b[ip+16], b[ip+17]} +
        {b[ip+18], b[ip+19]} + 6 + tcp_len;
    for (int i = 0; i < tcp_len; i += 2)
    total += {b[ip+20+i], (i + 1 < tcp_len) ? b[ip+21+i] : 8'd0};
    tcp_sum_ok = tcp_len >= 20 && ip + 20 + tcp_len <= CAPTURE_WORDS * 8 && fold(total) == 32'hffff;
    return words;
  endfunction

  // AXI4-LITE WRITE
  // AW and W are offered together. Returns the edge on which they were first seen.
  task automatic axil_write(input logic [19:0] addr, input logic [31:0] data, output int issue);
    @(negedge clk);
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wvalid  <= 1'b1;
    issue = edge_no + 1;
    fork
      begin
        do @(posedge clk); while (!s_axil_awready);
        @(negedge clk);
        s_axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_wready);
        @(negedge clk);
        s_axil_wvalid <= 1'b0;
      end
    join
    while (!bvalid_seen) @(negedge clk);
    if (s_axil_bresp != 2'b00) begin
      $error("write of %h to %h answered with response %0d", data, addr, s_axil_bresp);
      errors++;
    end
    while (s_axil_bvalid) @(negedge clk);
  endtask

  task automatic setup_write(input logic [19:0] addr, input logic [31:0] data);
    int issue;
    axil_write(addr, data, issue);
    repeat (4) @(negedge clk);
  endtask

  // FRAME START ON A GIVEN EDGE
  task automatic prepare();
    while (!bld_prep_idle) @(negedge clk);
    @(negedge clk);
    sch_prep_stb <= 1'b1;
    @(negedge clk);
    sch_prep_stb <= 1'b0;
    while (!bld_prep_ready) @(negedge clk);
  endtask

  // sch_start is high in the cycle before edge leave_edge, so the start word leaves on it
  task automatic start_on(input int leave_edge);
    while (edge_no < leave_edge - 1) @(negedge clk);
    if (edge_no != leave_edge - 1) begin
      $error("start for edge %0d missed, edge %0d has passed", leave_edge, edge_no);
      errors++;
    end
    if (!bld_free || !bld_prep_ready) begin
      $error("the builder cannot start a frame for edge %0d", leave_edge);
      errors++;
    end
    sch_start <= 1'b1;
    @(negedge clk);
    sch_start <= 1'b0;
  endtask

  // Learns how many edges after its issue a write to this address is answered on an idle bus.
  // The case runs repeat the same write, and each checks that its answer came on that edge.
  task automatic response_delay(input logic [19:0] addr, input logic [31:0] data,
                                output int delay);
    int issue;
    axil_write(addr, data, issue);
    delay = response_edge - issue;
    repeat (4) @(negedge clk);
  endtask

  // One case: the model is updated by apply() as the write would, a frame of SESSION starts
  // so that its start word leaves on edge b + offset, and its first two words must match the
  // model before or after the write, as given.
  // A staged low MAC word must change nothing, so such a case gives no_change.
  task automatic run_case(input string name, input logic [19:0] addr, input logic [31:0] data,
                          input int delay, input int offset, input bit expect_new,
                          input bit no_change = 1'b0);
    int issue;
    logic [191:0] old_words;
    logic [191:0] new_words;
    logic [191:0] seen;
    bit ip_sum_ok;
    bit tcp_sum_ok;
    old_words = expected_words();
    apply(addr, data);
    new_words = expected_words();
    if ((old_words == new_words) != no_change) begin
      $error("%s: the write %s the first words in the model", name,
             no_change ? "changes" : "changes nothing in");
      errors++;
    end
    prepare();
    words_seen = 0;
    fork
      axil_write(addr, data, issue);
      begin
        // the write is offered after this same negedge, so it is seen on the next edge
        @(negedge clk);
        start_on(edge_no + 1 + delay + offset);
      end
    join
    while (words_seen < CAPTURE_WORDS) @(negedge clk);
    if (response_edge - issue != delay) begin
      $error("%s: the write was answered %0d edges after its issue, not %0d", name,
             response_edge - issue, delay);
      errors++;
    end
    if (start_edge - response_edge != offset) begin
      $error("%s: the start word left on b + %0d, not b + %0d", name, start_edge - response_edge,
             offset);
      errors++;
    end
    seen = seen_words(ip_sum_ok, tcp_sum_ok);
    checks++;
    if (!ip_sum_ok || !tcp_sum_ok) begin
      $error("%s, start word on b + %0d: checksums IPv4 %0b TCP %0b", name, offset, ip_sum_ok,
             tcp_sum_ok);
      errors++;
    end
    if (seen !== (expect_new ? new_words : old_words)) begin
      $error("%s, start word on b + %0d: first words %h, expected the %s value %h", name, offset,
             seen, expect_new ? "new" : "old", expect_new ? new_words : old_words);
      errors++;
    end
    repeat (30) @(negedge clk);
  endtask

  // the model side of a write
  task automatic apply(input logic [19:0] addr, input logic [31:0] data);
    if (addr == MST_REG_GLOBAL + 20'h018) ref_local_ip = data;
    else if (addr == MST_REG_GLOBAL + 20'h010) begin
      ref_local_staged = 1'b1;
      ref_local_staged_word = data;
    end else if (addr == MST_REG_GLOBAL + 20'h014) begin
      ref_local_mac = {data[15:0], ref_local_staged ? ref_local_staged_word : ref_local_mac[31:0]};
      ref_local_staged = 1'b0;
    end else if (addr >= MST_REG_ARP && addr < MST_REG_ARP + 20'h80) begin
      int e = (addr - MST_REG_ARP) / 16;
      case ((addr - MST_REG_ARP) % 16)
        0: ref_arp_ip[e] = data;
        4: begin
          ref_arp_staged[e] = 1'b1;
          ref_arp_staged_word[e] = data;
        end
        8: begin
          ref_arp_mac[e] = {data[15:0], ref_arp_staged[e] ? ref_arp_staged_word[e] :
                            ref_arp_mac[e][31:0]};
          ref_arp_staged[e] = 1'b0;
        end
        default: ref_arp_valid[e] = data[0];
      endcase
    end else begin
      case (addr - MST_REG_SESSION - 20'(SESSION * 256))
        20'h00: ref_peer_ip = data;
        20'h04: ref_ports = data;
        20'h08: ref_vlan = data[16:0];
        20'h18: ref_next_hop = data;
        default: $fatal(1, "no model for a write to %h", addr);
      endcase
    end
  endtask

  task automatic setup(input logic [19:0] addr, input logic [31:0] data);
    apply(addr, data);
    setup_write(addr, data);
  endtask

  localparam logic [19:0] SESSION_BASE = MST_REG_SESSION + 20'(SESSION * 256);
  localparam logic [19:0] LOCAL_MAC_LO = MST_REG_GLOBAL + 20'h010;
  localparam logic [19:0] LOCAL_MAC_HI = MST_REG_GLOBAL + 20'h014;
  localparam logic [19:0] LOCAL_IP = MST_REG_GLOBAL + 20'h018;

  function automatic logic [19:0] arp_addr(input int e, input int offset);
    return MST_REG_ARP + 20'(16 * e + offset);
  endfunction

  // A table write takes effect two edges before its answer, LOCAL_MAC and LOCAL_IP on the
  // answer edge.
  localparam int TABLE_FIRST_NEW = -1;
  localparam int GLOBAL_FIRST_NEW = 1;

  initial begin
    int table_delay;
    int global_delay;
    repeat (4) @(negedge clk);
    rst <= 1'b0;
    rst_bus <= 1'b0;
    repeat (4) @(negedge clk);

    // peer on the local link, resolved by entry 2; entry 3 holds a router
    setup(LOCAL_MAC_LO, 32'h0a0b_0c0d);
    setup(LOCAL_MAC_HI, 32'h0000_0201);
    setup(LOCAL_IP, 32'hc0a8_0101);
    setup(SESSION_BASE + 20'h00, 32'hc0a8_0105);
    for (int e = 0; e < 8; e++) begin
      setup(arp_addr(e, 0), 32'h0a00_0000 + e);
      setup(arp_addr(e, 4), $urandom);
      setup(arp_addr(e, 8), $urandom);
      setup(arp_addr(e, 12), 1);
    end
    setup(arp_addr(2, 0), 32'hc0a8_0105);
    setup(arp_addr(3, 0), 32'hc0a8_01fe);
    while (!bld_free) @(negedge clk);

    response_delay(arp_addr(7, 4), 32'h1234_5678, table_delay);
    apply(arp_addr(7, 4), 32'h1234_5678);
    response_delay(LOCAL_MAC_LO, 32'h0a0b_0c0d, global_delay);
    $display("writes answered %0d (tables) and %0d (global) edges after their issue", table_delay,
             global_delay);

    // every kind of write with the start word on its first new edge and on the edge before
    for (int offset = TABLE_FIRST_NEW - 1; offset <= TABLE_FIRST_NEW; offset++) begin
      automatic bit expect_new = offset == TABLE_FIRST_NEW;
      run_case("ARP MAC low word staged", arp_addr(2, 4), $urandom, table_delay, offset, 1'b0,
               1'b1);
      run_case("ARP MAC committed by its high word", arp_addr(2, 8), $urandom, table_delay, offset,
               expect_new);
      run_case("ARP MAC high word alone", arp_addr(2, 8), $urandom, table_delay, offset,
               expect_new);
      run_case("session VLAN on", SESSION_BASE + 20'h08, 32'h0001_0000 | $urandom_range(1, 4094),
               table_delay, offset, expect_new);
      run_case("session VLAN tag", SESSION_BASE + 20'h08, 32'h0001_0000 | $urandom_range(1, 4094),
               table_delay, offset, expect_new);
      run_case("session VLAN off", SESSION_BASE + 20'h08, 32'h0, table_delay, offset, expect_new);
      run_case("next hop to the router", SESSION_BASE + 20'h18, 32'hc0a8_01fe, table_delay, offset,
               expect_new);
      run_case("router entry invalid", arp_addr(3, 12), 0, table_delay, offset, expect_new);
      run_case("router entry valid", arp_addr(3, 12), 1, table_delay, offset, expect_new);
      run_case("router address into a lower entry", arp_addr(1, 0), 32'hc0a8_01fe, table_delay,
               offset, expect_new);
      run_case("lower entry address away", arp_addr(1, 0), 32'h0a00_0001, table_delay, offset,
               expect_new);
      run_case("next hop back to the peer", SESSION_BASE + 20'h18, 0, table_delay, offset,
               expect_new);
      run_case("peer address to the router", SESSION_BASE + 20'h00, 32'hc0a8_01fe, table_delay,
               offset, expect_new);
      run_case("peer address back", SESSION_BASE + 20'h00, 32'hc0a8_0105, table_delay, offset,
               expect_new);
      run_case("session ports", SESSION_BASE + 20'h04, $urandom, table_delay, offset, expect_new);
    end
    for (int offset = GLOBAL_FIRST_NEW - 1; offset <= GLOBAL_FIRST_NEW; offset++) begin
      automatic bit expect_new = offset == GLOBAL_FIRST_NEW;
      run_case("LOCAL_MAC_LO staged", LOCAL_MAC_LO, $urandom, global_delay, offset, 1'b0, 1'b1);
      run_case("LOCAL_MAC committed by LOCAL_MAC_HI", LOCAL_MAC_HI, $urandom_range(0, 65535),
               global_delay, offset, expect_new);
      run_case("LOCAL_MAC_HI alone", LOCAL_MAC_HI, $urandom_range(0, 65535), global_delay,
               offset, expect_new);
      run_case("LOCAL_IP", LOCAL_IP, $urandom, global_delay, offset, expect_new);
    end

    if (checks != 38) begin
      $error("%0d cases ran, expected 38", checks);
      errors++;
    end
    if (errors == 0) $display("PASS tb_mst_hdr_write: %0d checks", checks);
    else $fatal(1, "FAIL tb_mst_hdr_write: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
