// Header assembly of one TCP or ARP frame, placed in wire lanes.
module mst_hdr_image (
    input wire        lane4,
    input wire        vlan_on,
    input wire [15:0] vlan_tci,
    input wire [47:0] dst_mac,
    input wire [47:0] src_mac,

    // ARP
    input wire        is_arp,
    input wire [15:0] arp_oper,
    input wire [47:0] arp_target_mac,
    input wire [31:0] arp_target_ip,

    // IPV4 AND TCP
    input wire [31:0] src_ip,
    input wire [31:0] dst_ip,
    input wire [15:0] src_port,
    input wire [15:0] dst_port,
    input wire [15:0] ip_id,
    input wire [10:0] payload_len,
    input wire [31:0] seq,
    input wire [31:0] ack,
    input wire [ 7:0] flags,
    input wire [15:0] window,
    input wire        mss_on,
    input wire [15:0] mss,
    input wire        wscale_on,
    input wire [ 3:0] wscale,
    input wire        ts_on,
    input wire [31:0] tsval,
    input wire [31:0] tsecr,

    output reg  [703:0] image,         // byte 0 in bits 7:0, checksum fields zero
    output wire [  6:0] header_len,    // wire bytes before the payload, lane shift included
    output wire [  6:0] ip_csum_pos,
    output wire [  6:0] tcp_csum_pos,
    output wire [ 15:0] ip_total_len,
    output wire [ 15:0] tcp_seg_len,   // pseudo-header length
    output wire [287:0] tcp_sum_words  // TCP header from SEQ to the end of the options
);

  `include "mst_defs.vh"

  localparam integer IMAGE_BYTES = 88;

  // TCP OPTIONS
  wire [ 31:0] mss_option = {8'd2, 8'd4, mss};
  wire [ 31:0] wscale_option = {8'd1, 8'd3, 8'd3, 4'd0, wscale};
  wire [ 95:0] ts_option = {8'd1, 8'd1, 8'd8, 8'd10, tsval, tsecr};
  reg  [159:0] options;

  always @(*) begin
    case ({
      mss_on, wscale_on, ts_on
    })
      3'b001:  options = {ts_option, 64'd0};
      3'b010:  options = {wscale_option, 128'd0};
      3'b011:  options = {wscale_option, ts_option, 32'd0};
      3'b100:  options = {mss_option, 128'd0};
      3'b101:  options = {mss_option, ts_option, 32'd0};
      3'b110:  options = {mss_option, wscale_option, 96'd0};
      3'b111:  options = {mss_option, wscale_option, ts_option};
      default: options = 160'd0;
    endcase
  end

  wire [3:0] data_offset = 4'd5 + {3'd0, mss_on} + {3'd0, wscale_on} + {2'd0, ts_on, ts_on};
  wire [5:0] tcp_header_len = {data_offset, 2'b00};

  // IPV4 AND TCP HEADERS
  assign tcp_seg_len  = {10'd0, tcp_header_len} + {5'd0, payload_len};
  assign ip_total_len = tcp_seg_len + MST_IP_HDR[15:0];

  wire [159:0] ip_header = {
    8'h45, 8'h00, ip_total_len, ip_id, 16'h4000, 8'd64, MST_IPPROTO_TCP, 16'h0000, src_ip, dst_ip
  };
  wire [319:0] tcp_header = {
    src_port, dst_port, seq, ack, data_offset, 4'd0, flags, window, 16'h0000, 16'h0000, options
  };
  wire [223:0] arp_body = {
    16'h0001, MST_ETYPE_IPV4, 8'd6, 8'd4, arp_oper, src_mac, src_ip, arp_target_mac, arp_target_ip
  };

  assign tcp_sum_words = tcp_header[287:0];

  // FRAME IN WIRE ORDER
  // These vectors hold wire byte 0 in their top bits and are reversed into lanes at the end.
  wire [15:0] ether_type = is_arp ? MST_ETYPE_ARP : MST_ETYPE_IPV4;
  wire [479:0] l3_part = is_arp ? {arp_body, 256'd0} : {ip_header, tcp_header};
  wire [623:0] frame_be = vlan_on ? {dst_mac, src_mac, MST_ETYPE_VLAN, vlan_tci, ether_type, l3_part} :
      {dst_mac, src_mac, ether_type, l3_part, 32'd0};
  wire [703:0] wire_be = lane4 ? {32'd0, frame_be, 48'd0} : {frame_be, 80'd0};

  integer i;

  always @(*) begin
    for (i = 0; i < IMAGE_BYTES; i = i + 1) begin
      image[8*i+:8] = wire_be[8*(IMAGE_BYTES-1-i)+:8];
    end
  end

  // LAYOUT
  wire [6:0] l2_len = 7'd14 + {4'd0, vlan_on, 2'b00} + {4'd0, lane4, 2'b00};

  assign header_len   = l2_len + (is_arp ? 7'd28 : 7'd20 + {1'b0, tcp_header_len});
  assign ip_csum_pos  = l2_len + 7'd10;
  assign tcp_csum_pos = l2_len + 7'd36;

endmodule
