// Header of the running frame: its fields, image and checksums from the layout cycle on.
module mst_frame_header #(
    parameter integer WORD_IDX_W = 8
) (
    input wire clk,

    // RUNNING FRAME
    input wire                  layout_cycle,
    input wire                  sum_cycle,
    input wire [WORD_IDX_W-1:0] word_index,
    input wire                  run_order,
    input wire [           1:0] run_class,
    input wire [           2:0] run_ctrl,
    input wire                  run_arp,
    input wire                  run_arp_reply,
    input wire                  run_rsp,
    input wire                  run_lane4,
    input wire                  run_vlan,
    input wire [          15:0] run_vlan_tci,
    input wire [          47:0] run_dst_mac,
    input wire [          47:0] run_src_mac,
    input wire [          31:0] run_arp_ip,
    input wire [          15:0] run_ip_id,
    input wire [          10:0] run_len,
    input wire [          15:0] run_psum,
    input wire [          31:0] run_tsval,
    input wire                  run_ts,
    input wire [          31:0] run_desc_seq,
    input wire [           7:0] run_desc_flags,
    input wire [          31:0] run_snd_nxt,

    // SESSION TABLE
    input wire [31:0] stb_local_ip,
    input wire [31:0] stb_peer_ip,
    input wire [15:0] stb_local_port,
    input wire [15:0] stb_peer_port,
    input wire [15:0] stb_ip_sum,
    input wire [15:0] stb_tcp_sum,
    input wire [15:0] stb_mss,
    input wire [ 3:0] stb_wscale,
    input wire        stb_ts_offer,

    // SESSION ENGINE
    input wire [31:0] eng_rcv_nxt,
    input wire [15:0] eng_rcv_wnd,
    input wire [31:0] eng_ts_recent,
    input wire [31:0] eng_snd_una,
    input wire [31:0] eng_iss,
    input wire        eng_fin_sent,
    input wire        eng_snd_wscale_ok,
    input wire        eng_rst_reply,
    input wire        eng_rst_ack_form,
    input wire [31:0] eng_rst_seq,

    // RESET REPLY AT THE HEAD OF ITS QUEUE
    input wire [31:0] rsp_ip,
    input wire [15:0] rsp_peer_port,
    input wire [15:0] rsp_local_port,
    input wire [31:0] rsp_seq,
    input wire [31:0] rsp_ack,
    input wire [ 7:0] rsp_flags,
    input wire [15:0] rsp_ip_sum,
    input wire [15:0] rsp_tcp_sum,

    // LAYOUT AND WORDS
    output wire [ 6:0] header_len,
    output wire [10:0] frame_end,
    output reg  [63:0] image_word,
    output wire [15:0] tcp_sum,

    // EVENT RECORD
    output wire [ 7:0] run_flags,
    output wire [31:0] run_seq,
    output wire [31:0] run_ack,
    output wire [15:0] run_wnd,
    output wire [31:0] run_txe_tsval
);

  `include "mst_defs.vh"

  localparam integer IMAGE_WORDS = 11;
  localparam integer TCP_SUM_OPERANDS = 21;
  localparam [7:0] FLAG_ACK = 8'h10;
  localparam [7:0] FLAG_PSH = 8'h08;
  localparam [7:0] FLAG_SYN = 8'h02;
  localparam [7:0] FLAG_FIN = 8'h01;
  localparam [7:0] FLAG_RST = 8'h04;
  localparam [15:0] ARP_OP_REQUEST = 16'd1;
  localparam [15:0] ARP_OP_REPLY = 16'd2;
  localparam [3:0] WSCALE_NONE = 4'd15;  // session option value for no window scale offered

  // LAYOUT REGISTERS
  reg [IMAGE_WORDS*64-1:0] image_reg;
  reg [6:0] ip_pos_reg;
  reg [6:0] tcp_pos_reg;
  reg [15:0] ip_const_sum_reg;
  reg [15:0] ip_total_reg;
  reg [15:0] tcp_const_sum_reg;
  reg [15:0] tcp_seg_len_reg;
  reg [287:0] tcp_words_reg;

  // event record of the running frame
  reg [7:0] run_flags_reg;
  reg [31:0] run_seq_reg;
  reg [31:0] run_ack_reg;
  reg [15:0] run_wnd_reg;
  reg [31:0] run_txe_tsval_reg;

  assign run_flags = run_flags_reg;
  assign run_seq = run_seq_reg;
  assign run_ack = run_ack_reg;
  assign run_wnd = run_wnd_reg;
  assign run_txe_tsval = run_txe_tsval_reg;

  // HEADER FIELDS OF THE FRAME
  // Valid in the cycle after the start, when the table and engine reads return.
  wire wscale_offered = stb_wscale != WSCALE_NONE;
  reg [31:0] field_seq;
  reg field_ack_on;
  reg [31:0] field_ack_value;
  reg [7:0] field_flags;
  reg field_mss_on;
  reg field_wscale_on;
  reg field_ts_on;

  always @(*) begin
    field_seq       = run_snd_nxt;
    field_ack_on    = 1'b1;
    field_ack_value = eng_rcv_nxt;
    field_flags     = FLAG_ACK;
    field_mss_on    = 1'b0;
    field_wscale_on = 1'b0;
    field_ts_on     = run_ts;
    if (run_order) begin
      field_flags = FLAG_ACK | FLAG_PSH;
      field_ts_on = run_ts;
    end else begin
      case (run_class)
        MST_CLASS_RETX: begin
          field_seq   = run_desc_seq;
          field_flags = run_desc_flags | FLAG_ACK;
        end
        MST_CLASS_HOST: begin
          field_flags = run_desc_flags | FLAG_ACK;
        end
        default: begin
          case (run_ctrl)
            MST_CTRL_SYN[2:0]: begin
              field_seq       = eng_iss;
              field_ack_on    = 1'b0;
              field_flags     = FLAG_SYN;
              field_mss_on    = 1'b1;
              field_wscale_on = wscale_offered;
              field_ts_on     = stb_ts_offer;
            end
            MST_CTRL_SYNACK[2:0]: begin
              field_seq       = eng_iss;
              field_flags     = FLAG_SYN | FLAG_ACK;
              field_mss_on    = 1'b1;
              field_wscale_on = eng_snd_wscale_ok && wscale_offered;
            end
            MST_CTRL_FIN[2:0]: begin
              // SND.NXT already counts a FIN that was sent, so its retransmission steps back.
              field_flags = FLAG_FIN | FLAG_ACK;
              if (eng_fin_sent) field_seq = run_snd_nxt - 32'd1;
            end
            MST_CTRL_RST[2:0]: begin
              // A reply to a segment takes the engine's stored SEQ or ACK. A host abort
              // sends SND.NXT.
              field_ack_on = 1'b0;
              field_flags  = FLAG_RST;
              if (eng_rst_reply) begin
                field_seq = eng_rst_seq;
                if (eng_rst_ack_form) begin
                  field_seq       = 32'd0;
                  field_ack_on    = 1'b1;
                  field_ack_value = eng_rst_seq;
                  field_flags     = FLAG_RST | FLAG_ACK;
                end
              end
            end
            MST_CTRL_PROBE[2:0]: field_seq = eng_snd_una - 32'd1;
            MST_CTRL_KEEPALIVE[2:0]: field_seq = run_snd_nxt - 32'd1;
            default: ;
          endcase
        end
      endcase
    end
    if (run_arp) begin
      field_seq    = 32'd0;
      field_ack_on = 1'b0;
      field_flags  = run_arp_reply ? ARP_OP_REPLY[7:0] : ARP_OP_REQUEST[7:0];
    end
    if (run_rsp) begin
      field_seq       = rsp_seq;
      field_ack_on    = 1'b1;
      field_ack_value = rsp_ack;
      field_flags     = rsp_flags;
      field_ts_on     = 1'b0;
    end
  end

  wire [31:0] field_ack = field_ack_on ? field_ack_value : 32'd0;
  wire [ 31:0] field_tsecr = (run_ctrl == MST_CTRL_SYN[2:0] && !run_order &&
      run_class == MST_CLASS_CTRL) ? 32'd0 : eng_ts_recent;

  // HEADER IMAGE
  wire [703:0] image;
  wire [6:0] image_ip_pos;
  wire [6:0] image_tcp_pos;
  wire [15:0] image_ip_total;
  wire [15:0] image_tcp_seg_len;
  wire [287:0] image_tcp_words;

  mst_hdr_image u_image (
      .lane4         (run_lane4),
      .vlan_on       (run_vlan),
      .vlan_tci      (run_vlan_tci),
      .dst_mac       (run_dst_mac),
      .src_mac       (run_src_mac),
      .is_arp        (run_arp),
      .arp_oper      (run_arp_reply ? ARP_OP_REPLY : ARP_OP_REQUEST),
      .arp_target_mac(run_arp_reply ? run_dst_mac : 48'd0),
      .arp_target_ip (run_arp_reply ? run_arp_ip : stb_peer_ip),
      .src_ip        (stb_local_ip),
      .dst_ip        (run_rsp ? rsp_ip : stb_peer_ip),
      .src_port      (run_rsp ? rsp_local_port : stb_local_port),
      .dst_port      (run_rsp ? rsp_peer_port : stb_peer_port),
      .ip_id         (run_ip_id),
      .payload_len   (run_len),
      .seq           (field_seq),
      .ack           (field_ack),
      .flags         (field_flags),
      .window        (run_rsp ? 16'd0 : eng_rcv_wnd),
      .mss_on        (field_mss_on),
      .mss           (stb_mss),
      .wscale_on     (field_wscale_on),
      .wscale        (stb_wscale),
      .ts_on         (field_ts_on),
      .tsval         (run_tsval),
      .tsecr         (field_tsecr),
      .image         (image),
      .header_len    (header_len),
      .ip_csum_pos   (image_ip_pos),
      .tcp_csum_pos  (image_tcp_pos),
      .ip_total_len  (image_ip_total),
      .tcp_seg_len   (image_tcp_seg_len),
      .tcp_sum_words (image_tcp_words)
  );

  wire [10:0] frame_bytes = {4'd0, header_len} + run_len;
  assign frame_end = frame_bytes - 11'd1;

  // REPLY HEADER SUMS
  // The sums of a reset reply leave out LOCAL_IP, which is added here from the same register
  // that the header takes it from.
  wire [15:0] rsp_ip_sum_local;
  wire [15:0] rsp_tcp_sum_local;

  mst_csum_csa #(
      .N    (3),
      .WIDTH(MST_SUM_W)
  ) u_rsp_ip_sum (
      .operands({rsp_ip_sum, stb_local_ip[31:16], stb_local_ip[15:0]}),
      .sum     (rsp_ip_sum_local)
  );

  mst_csum_csa #(
      .N    (3),
      .WIDTH(MST_SUM_W)
  ) u_rsp_tcp_sum (
      .operands({rsp_tcp_sum, stb_local_ip[31:16], stb_local_ip[15:0]}),
      .sum     (rsp_tcp_sum_local)
  );

  // CHECKSUMS
  // Summed in the second cycle after the start from the registered fields. The IPv4 checksum
  // word (word 3 at the earliest) is loaded in that same cycle, so the sum is also placed into
  // it on the way, and the image takes both sums for the later words.
  wire [15:0] ip_csum_field;
  wire [15:0] ip_sum;

  mst_csum_csa #(
      .N    (3),
      .WIDTH(MST_SUM_W)
  ) u_ip_sum (
      .operands({ip_const_sum_reg, ip_total_reg, run_ip_id}),
      .sum     (ip_sum)
  );

  assign ip_csum_field = {~ip_sum[7:0], ~ip_sum[15:8]};

  mst_csum_csa #(
      .N    (TCP_SUM_OPERANDS),
      .WIDTH(MST_SUM_W)
  ) u_tcp_sum (
      .operands({tcp_const_sum_reg, tcp_seg_len_reg, run_psum, tcp_words_reg}),
      .sum     (tcp_sum)
  );

  always @(posedge clk) begin
    if (layout_cycle) begin
      image_reg         <= image;
      ip_pos_reg        <= image_ip_pos;
      tcp_pos_reg       <= image_tcp_pos;
      ip_const_sum_reg  <= run_rsp ? rsp_ip_sum_local : stb_ip_sum;
      ip_total_reg      <= image_ip_total;
      tcp_const_sum_reg <= run_rsp ? rsp_tcp_sum_local : stb_tcp_sum;
      tcp_seg_len_reg   <= image_tcp_seg_len;
      tcp_words_reg     <= image_tcp_words;
      run_flags_reg     <= field_flags;
      run_seq_reg       <= field_seq;
      run_ack_reg       <= field_ack;
      run_wnd_reg       <= (run_arp || run_rsp) ? 16'd0 : eng_rcv_wnd;
      run_txe_tsval_reg <= field_ts_on && !run_arp ? run_tsval : 32'd0;
    end

    if (sum_cycle) begin
      image_reg[{ip_pos_reg, 3'b000}+:16] <= {~ip_sum[7:0], ~ip_sum[15:8]};
      if (!run_order) begin
        image_reg[{tcp_pos_reg, 3'b000}+:16] <= {~tcp_sum[7:0], ~tcp_sum[15:8]};
      end
    end
  end

  // HEADER WORD
  integer word;

  always @(*) begin
    image_word = 64'd0;
    for (word = 0; word < IMAGE_WORDS; word = word + 1) begin
      if ({{(32 - WORD_IDX_W) {1'b0}}, word_index} == word) begin
        image_word = (word == 2) ? image[191:128] : image_reg[64*word+:64];
      end
    end
    if (sum_cycle && ip_pos_reg[6:3] == word_index[3:0]) begin
      image_word[{ip_pos_reg[2:0], 3'b000}+:16] = ip_csum_field;
    end
  end

endmodule
