// Start of a frame: its session, lanes and first two words, all in the start cycle.
module mst_frame_start (
    // ORDER START
    input wire       ord_start,
    input wire [5:0] ord_start_session,
    input wire       ord_start_lane4,

    // PREPARED FRAME
    input wire        sch_start,
    input wire        sch_start_lane4,
    input wire [ 5:0] prep_session,
    input wire [ 1:0] prep_class,
    input wire [ 2:0] prep_ctrl,
    input wire        prep_arp_reply,
    input wire        prep_rst_reply,
    input wire [47:0] prep_arp_mac,

    // FIRST-WORD SOURCES
    input wire [  47:0] cfg_local_mac,
    input wire [  63:0] stb_vlan_on_vec,
    input wire [1023:0] stb_vlan_tci_vec,  // session x 16
    input wire [ 511:0] stb_hop_match,     // session x 8 ARP entries
    input wire [   7:0] stb_arp_valid,
    input wire [ 383:0] stb_arp_mac,       // entry x 48
    input wire [  63:0] eng_ts_on_vec,

    // RESET REPLY AT THE HEAD OF ITS QUEUE
    input wire [47:0] rsp_mac,
    input wire        rsp_vlan,
    input wire [15:0] rsp_tci,

    // START FIELDS
    output wire        start_any,
    output wire [ 5:0] start_session,
    output wire        start_lane4,
    output wire        start_arp,
    output wire        start_arp_reply,
    output wire        start_rsp,
    output wire        start_frame_vlan,
    output wire [15:0] start_frame_tci,
    output wire        start_frame_ts,
    output wire [47:0] start_frame_dst,
    output wire [ 6:0] start_frame_csum_pos,
    output wire [ 6:0] start_frame_payload_pos,
    output wire [63:0] start_word,
    output wire [63:0] start_second_word
);

  `include "mst_defs.vh"

  localparam [15:0] ARP_OP_REQUEST = 16'd1;
  localparam integer ARP_ENTRIES = 8;

  // START
  assign start_any = ord_start || sch_start;
  assign start_session = ord_start ? ord_start_session : prep_session;
  assign start_lane4 = ord_start ? ord_start_lane4 : sch_start_lane4;
  assign start_arp = !ord_start && prep_class == MST_CLASS_CTRL && prep_ctrl == MST_CTRL_ARP[2:0];
  assign start_arp_reply = start_arp && prep_arp_reply;
  wire [47:0] start_src_mac = cfg_local_mac;
  wire [15:0] start_vlan_tci = stb_vlan_tci_vec[{start_session, 4'd0}+:16];
  wire start_vlan = stb_vlan_on_vec[start_session];
  wire start_ts = eng_ts_on_vec[start_session];
  wire [ARP_ENTRIES-1:0] start_hits = stb_hop_match[{start_session, 3'd0}+:ARP_ENTRIES] &
      stb_arp_valid;
  reg [47:0] start_peer_mac;
  reg [47:0] start_dst_mac;
  reg [6:0] start_payload_pos;
  reg [6:0] start_csum_pos;
  integer entry;

  // peer MAC from the lowest valid entry that holds the next hop, zero if none
  always @(*) begin
    start_peer_mac = 48'd0;
    for (entry = ARP_ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (start_hits[entry]) start_peer_mac = stb_arp_mac[entry*48+:48];
    end
  end

  always @(*) begin
    if (start_arp_reply) start_dst_mac = prep_arp_mac;
    else if (start_arp) start_dst_mac = 48'hffff_ffff_ffff;
    else start_dst_mac = start_peer_mac;

    start_csum_pos = 7'd50 + {4'd0, start_lane4, 2'b00} + {4'd0, start_vlan, 2'b00};
    start_payload_pos = start_csum_pos + 7'd4 + {3'd0, start_ts, start_ts, 2'b00};
  end

  // RESET REPLY START
  // A reset reply belongs to no session. Its first words take the local MAC as every frame does
  // and everything else from the reply queue, without timestamps.
  assign start_rsp = !ord_start && prep_class == MST_CLASS_CTRL && prep_rst_reply;
  assign start_frame_vlan = start_rsp ? rsp_vlan : start_vlan;
  assign start_frame_tci = start_rsp ? rsp_tci : start_vlan_tci;
  assign start_frame_ts = !start_rsp && start_ts;
  assign start_frame_dst = start_rsp ? rsp_mac : start_dst_mac;
  wire [6:0] start_rsp_csum_pos = 7'd50 + {4'd0, start_lane4, 2'b00} + {4'd0, rsp_vlan, 2'b00};
  assign start_frame_csum_pos = start_rsp ? start_rsp_csum_pos : start_csum_pos;
  assign start_frame_payload_pos = start_rsp ? start_rsp_csum_pos + 7'd4 : start_payload_pos;

  // FIRST TWO WORDS
  // Both come from registered fields and constants only. Synthesis keeps the 16 bytes used here.
  /* verilator lint_off UNUSEDSIGNAL */  // the IPv4 and TCP part of the start image is not used
  wire [703:0] start_image;
  wire [  6:0] start_header_len;
  wire [  6:0] start_ip_pos;
  wire [  6:0] start_tcp_pos;
  wire [ 15:0] start_ip_total;
  wire [ 15:0] start_tcp_seg_len;
  wire [287:0] start_tcp_words;
  /* verilator lint_on UNUSEDSIGNAL */

  mst_hdr_image u_start_image (
      .lane4         (start_lane4),
      .vlan_on       (start_frame_vlan),
      .vlan_tci      (start_frame_tci),
      .dst_mac       (start_frame_dst),
      .src_mac       (start_src_mac),
      .is_arp        (start_arp),
      .arp_oper      (ARP_OP_REQUEST),
      .arp_target_mac(48'd0),
      .arp_target_ip (32'd0),
      .src_ip        (32'd0),
      .dst_ip        (32'd0),
      .src_port      (16'd0),
      .dst_port      (16'd0),
      .ip_id         (16'd0),
      .payload_len   (11'd0),
      .seq           (32'd0),
      .ack           (32'd0),
      .flags         (8'd0),
      .window        (16'd0),
      .mss_on        (1'b0),
      .mss           (16'd0),
      .wscale_on     (1'b0),
      .wscale        (4'd0),
      .ts_on         (1'b0),
      .tsval         (32'd0),
      .tsecr         (32'd0),
      .image         (start_image),
      .header_len    (start_header_len),
      .ip_csum_pos   (start_ip_pos),
      .tcp_csum_pos  (start_tcp_pos),
      .ip_total_len  (start_ip_total),
      .tcp_seg_len   (start_tcp_seg_len),
      .tcp_sum_words (start_tcp_words)
  );

  assign start_word = start_image[63:0];
  assign start_second_word = start_image[127:64];

endmodule
