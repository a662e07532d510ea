// Receive parser that checks and splits every frame in cut-through and reports one verdict per frame.
module mst_rx_parser #(
    parameter integer CNT_W = 32
) (
    input wire clk,
    input wire rst,

    // MAC RECEIVE
    input wire        mrx_valid,
    input wire [63:0] mrx_data,
    input wire [ 7:0] mrx_keep,
    input wire        mrx_first,
    input wire        mrx_last,
    input wire        mrx_bad,

    // CONFIGURATION
    input wire [47:0] cfg_local_mac,
    input wire [31:0] cfg_local_ip,

    // CAM WRITES
    input wire        stb_cam_wr_valid,
    input wire [ 5:0] stb_cam_wr_index,
    input wire        stb_cam_wr_valid_bit,
    input wire [31:0] stb_cam_wr_peer_ip,
    input wire [15:0] stb_cam_wr_peer_port,
    input wire [15:0] stb_cam_wr_local_port,
    input wire [11:0] stb_cam_wr_vlan_id,

    // SESSION STATE
    input wire [63:0] eng_closed,

    // ARP
    output wire        prs_arp_valid,
    output wire [31:0] prs_arp_ip,
    output wire [47:0] prs_arp_mac,
    output wire        prs_arp_req_valid,
    output wire [31:0] prs_arp_req_ip,
    output wire [47:0] prs_arp_req_mac,

    // SEGMENT SUMMARY
    output wire        prs_sum_valid,
    input  wire        prs_sum_ready,
    output wire [ 5:0] prs_sum_session,
    output wire [31:0] prs_sum_seq,
    output wire [31:0] prs_sum_ack,
    output wire [ 7:0] prs_sum_flags,
    output wire [15:0] prs_sum_wnd,
    output wire [10:0] prs_sum_len,
    output wire        prs_sum_mss_valid,
    output wire [15:0] prs_sum_mss,
    output wire        prs_sum_ws_valid,
    output wire [ 3:0] prs_sum_ws,
    output wire        prs_sum_ts_valid,
    output wire [31:0] prs_sum_tsval,
    output wire [31:0] prs_sum_tsecr,
    output wire [ 5:0] prs_sum_handle,

    // RESET REPLY REQUEST
    output wire        prs_rsp_valid,
    output wire [47:0] prs_rsp_mac,
    output wire        prs_rsp_vlan,
    output wire [15:0] prs_rsp_tci,
    output wire [31:0] prs_rsp_ip,
    output wire [15:0] prs_rsp_peer_port,
    output wire [15:0] prs_rsp_local_port,
    output wire [31:0] prs_rsp_seq,
    output wire [31:0] prs_rsp_ack,
    output wire [ 7:0] prs_rsp_flags,
    output wire [10:0] prs_rsp_len,

    // RX FIFO
    output wire         prs_rxf_wr_valid,
    output wire [  6:0] prs_rxf_wr_offset,
    output wire [255:0] prs_rxf_wr_data,
    input  wire [  9:0] rxf_free_rows,
    output wire         prs_rxf_alloc_valid,
    output wire [  6:0] prs_rxf_alloc_rows,
    input  wire         rxf_slot_free,
    input  wire [  4:0] rxf_alloc_slot,
    output wire         prs_rxf_pub_valid,
    output wire [  4:0] prs_rxf_pub_slot,
    output wire         prs_rxf_pub_keep,
    output wire [  5:0] prs_rxf_pub_session,

    // COUNTERS
    output wire [CNT_W-1:0] prs_cnt_frames,
    output wire [CNT_W-1:0] prs_cnt_runt,
    output wire [CNT_W-1:0] prs_cnt_bad,
    output wire [CNT_W-1:0] prs_cnt_dmac,
    output wire [CNT_W-1:0] prs_cnt_etype,
    output wire [CNT_W-1:0] prs_cnt_arp_reply,
    output wire [CNT_W-1:0] prs_cnt_arp_request,
    output wire [CNT_W-1:0] prs_cnt_arp_other,
    output wire [CNT_W-1:0] prs_cnt_ip_hdr,
    output wire [CNT_W-1:0] prs_cnt_ip_csum,
    output wire [CNT_W-1:0] prs_cnt_frag,
    output wire [CNT_W-1:0] prs_cnt_proto,
    output wire [CNT_W-1:0] prs_cnt_ip_dst,
    output wire [CNT_W-1:0] prs_cnt_tcp_hdr,
    output wire [CNT_W-1:0] prs_cnt_tcp_csum,
    output wire [CNT_W-1:0] prs_cnt_no_session,
    output wire [CNT_W-1:0] prs_cnt_vlan,
    output wire [CNT_W-1:0] prs_cnt_closed,
    output wire [CNT_W-1:0] prs_cnt_fifo_full,
    output wire [CNT_W-1:0] prs_cnt_sum_full,
    output wire [CNT_W-1:0] prs_cnt_accepted
);

  `include "mst_defs.vh"

  localparam integer LEN_W = 11;
  localparam integer OPT_BYTES = 40;
  localparam integer OPT_W = OPT_BYTES * 8;
  localparam [15:0] ARP_HTYPE_ETHER = 16'd1;
  localparam [15:0] ARP_OPER_REQUEST = 16'd1;
  localparam [15:0] ARP_OPER_REPLY = 16'd2;
  localparam [LEN_W-1:0] ARP_BYTES = 11'd28;
  localparam [3:0] IP_VERSION_4 = 4'd4;
  localparam [3:0] HDR_WORDS_MIN = 4'd5;
  localparam [LEN_W-1:0] TCP_HDR_BYTES = 11'd20;

  // ETHERNET HEADER AND L3 STREAM
  wire        frame_end;
  wire        frame_runt;
  wire        end_dmac_local;
  wire        end_dmac_bcast;
  wire        end_ipv4;
  wire        end_arp;
  wire        end_bad;
  wire [11:0] end_vlan_id;
  wire        end_vlan;
  wire [15:0] end_tci;
  wire [47:0] end_smac;
  wire        l3_valid;
  wire [63:0] l3_data;
  wire [ 7:0] l3_keep;
  wire [ 7:0] l3_idx;
  wire        l3_last;
  wire        l3_runt;
  wire        l3_ipv4;

  mst_rx_eth u_eth (
      .clk           (clk),
      .rst           (rst),
      .mrx_valid     (mrx_valid),
      .mrx_data      (mrx_data),
      .mrx_keep      (mrx_keep),
      .mrx_first     (mrx_first),
      .mrx_last      (mrx_last),
      .mrx_bad       (mrx_bad),
      .cfg_local_mac (cfg_local_mac),
      .frame_end     (frame_end),
      .frame_runt    (frame_runt),
      .end_dmac_local(end_dmac_local),
      .end_dmac_bcast(end_dmac_bcast),
      .end_ipv4      (end_ipv4),
      .end_arp       (end_arp),
      .end_bad       (end_bad),
      .end_vlan_id   (end_vlan_id),
      .end_vlan      (end_vlan),
      .end_tci       (end_tci),
      .end_smac      (end_smac),
      .l3_valid      (l3_valid),
      .l3_data       (l3_data),
      .l3_keep       (l3_keep),
      .l3_idx        (l3_idx),
      .l3_last       (l3_last),
      .l3_runt       (l3_runt),
      .l3_ipv4       (l3_ipv4)
  );

  // IPV4 HEADER, SUMS AND TCP STREAM
  wire [     63:0] l3_word0;
  wire [     63:0] l3_word1;
  wire [     31:0] l3_word2;
  wire [     31:0] l3_word3;
  wire [LEN_W-1:0] l3_bytes;
  wire             ip_acc_valid;
  wire [     15:0] ip_acc_sum;
  wire             tcp_acc_valid;
  wire [     15:0] tcp_acc_sum;
  wire             tcp_valid;
  wire [     63:0] tcp_data;
  wire [      7:0] tcp_keep;
  wire [      7:0] tcp_idx;
  wire             tcp_last;
  wire             tcp_runt;
  wire             tcp_payload_ok;

  mst_rx_ip u_ip (
      .clk           (clk),
      .rst           (rst),
      .l3_valid      (l3_valid),
      .l3_data       (l3_data),
      .l3_keep       (l3_keep),
      .l3_idx        (l3_idx),
      .l3_last       (l3_last),
      .l3_runt       (l3_runt),
      .l3_ipv4       (l3_ipv4),
      .l3_word0      (l3_word0),
      .l3_word1      (l3_word1),
      .l3_word2      (l3_word2),
      .l3_word3      (l3_word3),
      .l3_bytes      (l3_bytes),
      .ip_acc_valid  (ip_acc_valid),
      .ip_acc_sum    (ip_acc_sum),
      .tcp_acc_valid (tcp_acc_valid),
      .tcp_acc_sum   (tcp_acc_sum),
      .tcp_valid     (tcp_valid),
      .tcp_data      (tcp_data),
      .tcp_keep      (tcp_keep),
      .tcp_idx       (tcp_idx),
      .tcp_last      (tcp_last),
      .tcp_runt      (tcp_runt),
      .tcp_payload_ok(tcp_payload_ok)
  );

  wire [      3:0] ip_version = l3_word0[7:4];
  wire [      3:0] ip_ihl = l3_word0[3:0];
  wire [     15:0] ip_total_len = {l3_word0[23:16], l3_word0[31:24]};
  wire             ip_more_frags = l3_word0[53];
  wire [     12:0] ip_frag_offset = {l3_word0[52:48], l3_word0[63:56]};
  wire [      7:0] ip_proto = l3_word1[15:8];
  wire [     31:0] ip_src = {l3_word1[39:32], l3_word1[47:40], l3_word1[55:48], l3_word1[63:56]};
  wire [     31:0] ip_dst = {l3_word2[7:0], l3_word2[15:8], l3_word2[23:16], l3_word2[31:24]};
  wire [      5:0] ip_hdr_bytes = {ip_ihl, 2'b00};

  // TCP HEADER AND PAYLOAD ROWS
  wire [     15:0] tcp_src_port;
  wire [     15:0] tcp_dst_port;
  wire [     31:0] tcp_seq;
  wire [     31:0] tcp_ack;
  wire [      3:0] tcp_doff;
  wire [      7:0] tcp_flags;
  wire [     15:0] tcp_wnd;
  wire [OPT_W-1:0] opt_area;
  wire             payload_valid;
  wire             payload_alloc;
  wire             payload_overflow;

  mst_rx_payload u_payload (
      .clk                (clk),
      .rst                (rst),
      .tcp_valid          (tcp_valid),
      .tcp_data           (tcp_data),
      .tcp_keep           (tcp_keep),
      .tcp_idx            (tcp_idx),
      .tcp_last           (tcp_last),
      .tcp_runt           (tcp_runt),
      .tcp_payload_ok     (tcp_payload_ok),
      .tcp_src_port       (tcp_src_port),
      .tcp_dst_port       (tcp_dst_port),
      .tcp_seq            (tcp_seq),
      .tcp_ack            (tcp_ack),
      .tcp_doff           (tcp_doff),
      .tcp_flags          (tcp_flags),
      .tcp_wnd            (tcp_wnd),
      .opt_area           (opt_area),
      .prs_rxf_wr_valid   (prs_rxf_wr_valid),
      .prs_rxf_wr_offset  (prs_rxf_wr_offset),
      .prs_rxf_wr_data    (prs_rxf_wr_data),
      .rxf_free_rows      (rxf_free_rows),
      .prs_rxf_alloc_valid(prs_rxf_alloc_valid),
      .prs_rxf_alloc_rows (prs_rxf_alloc_rows),
      .rxf_slot_free      (rxf_slot_free),
      .payload_valid      (payload_valid),
      .payload_alloc      (payload_alloc),
      .payload_overflow   (payload_overflow)
  );

  wire [5:0] tcp_hdr_bytes = {tcp_doff, 2'b00};

  // QUEUE STATUS
  // The option queue is never pushed when full, which the bound checker
  // proves from these outputs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire opt_in_ready;
  wire [1:0] opt_in_count;
  wire [1:0] opt_in_free;
  /* verilator lint_on UNUSEDSIGNAL */

  // FRAME RECORD
  // Taken when the last TCP-stream word is in its register, the last cycle in
  // which the L3 header words still belong to this frame.
  wire record_push = tcp_valid && tcp_last && !tcp_runt;
  wire [LEN_W-1:0] tcp_len = ip_total_len[LEN_W-1:0] - {5'd0, ip_hdr_bytes};
  wire ip_hdr_error = (ip_version != IP_VERSION_4) || (ip_ihl < HDR_WORDS_MIN) ||
      (ip_total_len < {10'd0, ip_hdr_bytes}) || (ip_total_len > {5'd0, l3_bytes});
  wire tcp_hdr_error = (tcp_len < TCP_HDR_BYTES) || (tcp_doff < HDR_WORDS_MIN) ||
      ({5'd0, tcp_hdr_bytes} > tcp_len);
  wire [5:0] opt_length = tcp_hdr_error ? 6'd0 : (tcp_hdr_bytes - 6'd20);

  wire [15:0] arp_htype = {l3_word0[7:0], l3_word0[15:8]};
  wire [15:0] arp_ptype = {l3_word0[23:16], l3_word0[31:24]};
  wire [15:0] arp_oper = {l3_word0[55:48], l3_word0[63:56]};
  wire [47:0] arp_sha = {
    l3_word1[7:0],
    l3_word1[15:8],
    l3_word1[23:16],
    l3_word1[31:24],
    l3_word1[39:32],
    l3_word1[47:40]
  };
  wire [31:0] arp_spa = {l3_word1[55:48], l3_word1[63:56], l3_word2[7:0], l3_word2[15:8]};
  wire [31:0] arp_tpa = {l3_word3[7:0], l3_word3[15:8], l3_word3[23:16], l3_word3[31:24]};
  wire arp_format_ok = (arp_htype == ARP_HTYPE_ETHER) && (arp_ptype == MST_ETYPE_IPV4) &&
      (l3_word0[39:32] == 8'd6) && (l3_word0[47:40] == 8'd4) && (l3_bytes >= ARP_BYTES);

  // SESSION LOOKUP
  wire cam_valid;
  wire cam_hit;
  wire [5:0] cam_index;
  wire cam_vlan_ok;

  mst_tuple_cam #(
      .ENTRIES(MST_SESSIONS)
  ) u_cam (
      .clk                  (clk),
      .rst                  (rst),
      .stb_cam_wr_valid     (stb_cam_wr_valid),
      .stb_cam_wr_index     (stb_cam_wr_index),
      .stb_cam_wr_valid_bit (stb_cam_wr_valid_bit),
      .stb_cam_wr_peer_ip   (stb_cam_wr_peer_ip),
      .stb_cam_wr_peer_port (stb_cam_wr_peer_port),
      .stb_cam_wr_local_port(stb_cam_wr_local_port),
      .stb_cam_wr_vlan_id   (stb_cam_wr_vlan_id),
      .lookup_valid         (record_push),
      .lookup_peer_ip       (ip_src),
      .lookup_peer_port     (tcp_src_port),
      .lookup_local_port    (tcp_dst_port),
      .lookup_vlan_id       (end_vlan_id),
      .result_valid         (cam_valid),
      .result_hit           (cam_hit),
      .result_index         (cam_index),
      .result_vlan_ok       (cam_vlan_ok)
  );

  // OPTIONS
  wire             opt_in_valid;
  wire [OPT_W+5:0] opt_in_data;
  wire             opt_walk_ready;
  wire             opt_done;
  wire             opt_malformed;
  wire             opt_mss_valid;
  wire [     15:0] opt_mss;
  wire             opt_ws_valid;
  wire [      3:0] opt_ws;
  wire             opt_ts_valid;
  wire [     31:0] opt_tsval;
  wire [     31:0] opt_tsecr;

  mst_fifo #(
      .WIDTH(OPT_W + 6),
      .DEPTH(2)
  ) u_opt_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(record_push),
      .s_ready(opt_in_ready),
      .s_data ({opt_length, opt_area}),
      .m_valid(opt_in_valid),
      .m_ready(opt_walk_ready),
      .m_data (opt_in_data),
      .count  (opt_in_count),
      .free   (opt_in_free)
  );

  mst_rx_tcp_opts u_opts (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (opt_in_valid),
      .s_ready  (opt_walk_ready),
      .s_area   (opt_in_data[OPT_W-1:0]),
      .s_length (opt_in_data[OPT_W+5:OPT_W]),
      .done     (opt_done),
      .malformed(opt_malformed),
      .mss_valid(opt_mss_valid),
      .mss      (opt_mss),
      .ws_valid (opt_ws_valid),
      .ws       (opt_ws),
      .ts_valid (opt_ts_valid),
      .tsval    (opt_tsval),
      .tsecr    (opt_tsecr)
  );

  // VERDICT
  mst_rx_verdict #(
      .CNT_W(CNT_W)
  ) u_verdict (
      .clk                (clk),
      .rst                (rst),
      .frame_end          (frame_end),
      .frame_runt         (frame_runt),
      .record_valid       (record_push),
      .frame_bad          (end_bad),
      .dmac_local         (end_dmac_local),
      .dmac_bcast         (end_dmac_bcast),
      .is_ipv4            (end_ipv4),
      .is_arp             (end_arp),
      .ip_hdr_error       (ip_hdr_error),
      .ip_frag            (ip_more_frags || (ip_frag_offset != 13'd0)),
      .ip_proto_tcp       (ip_proto == MST_IPPROTO_TCP),
      .ip_dst_ok          (ip_dst == cfg_local_ip),
      .tcp_hdr_error      (tcp_hdr_error),
      .arp_format_ok      (arp_format_ok),
      .tcp_len            (tcp_len),
      .arp_reply          (arp_oper == ARP_OPER_REPLY),
      .arp_request        (arp_oper == ARP_OPER_REQUEST),
      .arp_tpa_ok         (arp_tpa == cfg_local_ip),
      .arp_sha            (arp_sha),
      .arp_spa            (arp_spa),
      .seq                (tcp_seq),
      .ack                (tcp_ack),
      .flags              (tcp_flags),
      .wnd                (tcp_wnd),
      .payload_len        (tcp_len - {5'd0, tcp_hdr_bytes}),
      .src_mac            (end_smac),
      .vlan               (end_vlan),
      .tci                (end_tci),
      .src_ip             (ip_src),
      .src_port           (tcp_src_port),
      .dst_port           (tcp_dst_port),
      .payload_valid      (payload_valid),
      .payload_alloc      (payload_alloc),
      .payload_overflow   (payload_overflow),
      .payload_slot       (rxf_alloc_slot),
      .cam_valid          (cam_valid),
      .cam_hit            (cam_hit),
      .cam_index          (cam_index),
      .cam_vlan_ok        (cam_vlan_ok),
      .eng_closed         (eng_closed),
      .opt_valid          (opt_done),
      .opt_malformed      (opt_malformed),
      .opt_mss_valid      (opt_mss_valid),
      .opt_mss            (opt_mss),
      .opt_ws_valid       (opt_ws_valid),
      .opt_ws             (opt_ws),
      .opt_ts_valid       (opt_ts_valid),
      .opt_tsval          (opt_tsval),
      .opt_tsecr          (opt_tsecr),
      .sum_valid          (ip_acc_valid && tcp_acc_valid),
      .ip_sum             (ip_acc_sum),
      .tcp_sum            (tcp_acc_sum),
      .prs_arp_valid      (prs_arp_valid),
      .prs_arp_ip         (prs_arp_ip),
      .prs_arp_mac        (prs_arp_mac),
      .prs_arp_req_valid  (prs_arp_req_valid),
      .prs_arp_req_ip     (prs_arp_req_ip),
      .prs_arp_req_mac    (prs_arp_req_mac),
      .prs_sum_valid      (prs_sum_valid),
      .prs_sum_ready      (prs_sum_ready),
      .prs_sum_session    (prs_sum_session),
      .prs_sum_seq        (prs_sum_seq),
      .prs_sum_ack        (prs_sum_ack),
      .prs_sum_flags      (prs_sum_flags),
      .prs_sum_wnd        (prs_sum_wnd),
      .prs_sum_len        (prs_sum_len),
      .prs_sum_mss_valid  (prs_sum_mss_valid),
      .prs_sum_mss        (prs_sum_mss),
      .prs_sum_ws_valid   (prs_sum_ws_valid),
      .prs_sum_ws         (prs_sum_ws),
      .prs_sum_ts_valid   (prs_sum_ts_valid),
      .prs_sum_tsval      (prs_sum_tsval),
      .prs_sum_tsecr      (prs_sum_tsecr),
      .prs_sum_handle     (prs_sum_handle),
      .prs_rsp_valid      (prs_rsp_valid),
      .prs_rsp_mac        (prs_rsp_mac),
      .prs_rsp_vlan       (prs_rsp_vlan),
      .prs_rsp_tci        (prs_rsp_tci),
      .prs_rsp_ip         (prs_rsp_ip),
      .prs_rsp_peer_port  (prs_rsp_peer_port),
      .prs_rsp_local_port (prs_rsp_local_port),
      .prs_rsp_seq        (prs_rsp_seq),
      .prs_rsp_ack        (prs_rsp_ack),
      .prs_rsp_flags      (prs_rsp_flags),
      .prs_rsp_len        (prs_rsp_len),
      .prs_rxf_pub_valid  (prs_rxf_pub_valid),
      .prs_rxf_pub_slot   (prs_rxf_pub_slot),
      .prs_rxf_pub_keep   (prs_rxf_pub_keep),
      .prs_rxf_pub_session(prs_rxf_pub_session),
      .prs_cnt_frames     (prs_cnt_frames),
      .prs_cnt_runt       (prs_cnt_runt),
      .prs_cnt_bad        (prs_cnt_bad),
      .prs_cnt_dmac       (prs_cnt_dmac),
      .prs_cnt_etype      (prs_cnt_etype),
      .prs_cnt_arp_reply  (prs_cnt_arp_reply),
      .prs_cnt_arp_request(prs_cnt_arp_request),
      .prs_cnt_arp_other  (prs_cnt_arp_other),
      .prs_cnt_ip_hdr     (prs_cnt_ip_hdr),
      .prs_cnt_ip_csum    (prs_cnt_ip_csum),
      .prs_cnt_frag       (prs_cnt_frag),
      .prs_cnt_proto      (prs_cnt_proto),
      .prs_cnt_ip_dst     (prs_cnt_ip_dst),
      .prs_cnt_tcp_hdr    (prs_cnt_tcp_hdr),
      .prs_cnt_tcp_csum   (prs_cnt_tcp_csum),
      .prs_cnt_no_session (prs_cnt_no_session),
      .prs_cnt_vlan       (prs_cnt_vlan),
      .prs_cnt_closed     (prs_cnt_closed),
      .prs_cnt_fifo_full  (prs_cnt_fifo_full),
      .prs_cnt_sum_full   (prs_cnt_sum_full),
      .prs_cnt_accepted   (prs_cnt_accepted)
  );

endmodule
