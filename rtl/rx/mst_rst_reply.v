// Reset replies to segments without a connection, limited per window and queued for the builder.
module mst_rst_reply #(
    parameter integer SESSIONS = 64
) (
    input wire clk,
    input wire rst,
    input wire tick,

    // CONFIGURATION
    input wire [15:0] cfg_rst_limit,
    input wire [31:0] cfg_rst_interval, // timer ticks

    // REQUEST FROM THE PARSER
    input wire        prs_rsp_valid,
    input wire [47:0] prs_rsp_mac,
    input wire        prs_rsp_vlan,
    input wire [15:0] prs_rsp_tci,
    input wire [31:0] prs_rsp_ip,
    input wire [15:0] prs_rsp_peer_port,
    input wire [15:0] prs_rsp_local_port,
    input wire [31:0] prs_rsp_seq,
    input wire [31:0] prs_rsp_ack,
    input wire [ 7:0] prs_rsp_flags,
    input wire [10:0] prs_rsp_len,

    // REQUEST FROM THE ENGINE, FOR A SESSION THAT CLOSED
    input wire        eng_rsp_valid,
    input wire [ 5:0] eng_rsp_session,
    input wire [31:0] eng_rsp_peer_ip,
    input wire [15:0] eng_rsp_peer_port,
    input wire [15:0] eng_rsp_local_port,
    input wire [31:0] eng_rsp_seq,
    input wire [31:0] eng_rsp_ack,
    input wire [ 7:0] eng_rsp_flags,
    input wire [10:0] eng_rsp_len,

    // SESSION VLAN TAGS AND PEER MACS
    input wire [   SESSIONS-1:0] stb_vlan_on_vec,
    input wire [SESSIONS*16-1:0] stb_vlan_tci_vec,  // session x 16
    input wire [ SESSIONS*8-1:0] stb_hop_match,     // session x 8 ARP entries
    input wire [            7:0] stb_arp_valid,
    input wire [          383:0] stb_arp_mac,       // entry x 48

    // REPLY AT THE HEAD OF THE QUEUE
    output wire        rsp_pending,     // a reply waits and has not been taken
    input  wire        sch_rsp_take,    // the scheduler prepares the head reply
    input  wire        bld_rsp_done,    // the builder no longer reads the head reply
    output wire [47:0] rsp_mac,
    output wire        rsp_vlan,
    output wire [15:0] rsp_tci,
    output wire [31:0] rsp_ip,
    output wire [15:0] rsp_peer_port,
    output wire [15:0] rsp_local_port,
    output wire [31:0] rsp_seq,
    output wire [31:0] rsp_ack,
    output wire [ 7:0] rsp_flags,
    output wire [15:0] rsp_ip_sum,      // IPv4 header sum without length, identification, LOCAL_IP
    output wire [15:0] rsp_tcp_sum,     // pseudo-header peer address, protocol and ports

    // COUNTERS
    output reg [31:0] rsp_cnt_sent,
    output reg [31:0] rsp_cnt_dropped
);

  `include "mst_defs.vh"

  localparam integer QUEUE_DEPTH = 2;
  localparam integer ENTRY_W = 48 + 1 + 16 + 32 + 16 + 16 + 32 + 32 + 8 + 16 + 16;
  localparam integer REQUEST_W = 48 + 1 + 16 + 32 + 16 + 16 + 32 + 32 + 8 + 11;
  localparam integer ARP_ENTRIES = 8;
  localparam [15:0] IP_VERSION_WORD = 16'h4500;
  localparam [15:0] IP_FLAGS_WORD = 16'h4000;
  localparam [15:0] IP_TTL_PROTO_WORD = {8'd64, MST_IPPROTO_TCP};
  localparam [15:0] PSEUDO_PROTO_WORD = {8'd0, MST_IPPROTO_TCP};
  localparam [7:0] FLAG_RST = 8'h04;
  localparam [7:0] FLAG_ACK = 8'h10;

  // ENGINE REQUEST
  // The segment matched the session, so the reply takes the session's VLAN tag and peer MAC, the
  // MAC from the lowest valid ARP entry that holds its next hop as for every frame of the session.
  wire [ARP_ENTRIES-1:0] eng_hits = stb_hop_match[{eng_rsp_session, 3'd0}+:ARP_ENTRIES] &
      stb_arp_valid;
  reg [47:0] eng_peer_mac;
  integer entry;

  always @(*) begin
    eng_peer_mac = 48'd0;
    for (entry = ARP_ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (eng_hits[entry]) eng_peer_mac = stb_arp_mac[entry*48+:48];
    end
  end

  // An engine request waits here for one cycle. A parser request on that cycle goes first and
  // the engine request waits one more, which is enough because parser requests are a frame
  // apart and engine requests two cycles apart.
  reg                  eng_wait_valid_reg;
  reg  [REQUEST_W-1:0] eng_wait_reg;
  wire                 eng_wait_take = eng_wait_valid_reg && !prs_rsp_valid;

  always @(posedge clk) begin
    if (rst) begin
      eng_wait_valid_reg <= 1'b0;
    end else if (eng_rsp_valid) begin
      eng_wait_valid_reg <= 1'b1;
    end else if (eng_wait_take) begin
      eng_wait_valid_reg <= 1'b0;
    end
    if (eng_rsp_valid) begin
      eng_wait_reg <= {
        eng_peer_mac,
        stb_vlan_on_vec[eng_rsp_session],
        stb_vlan_tci_vec[{eng_rsp_session, 4'd0}+:16],
        eng_rsp_peer_ip,
        eng_rsp_peer_port,
        eng_rsp_local_port,
        eng_rsp_seq,
        eng_rsp_ack,
        eng_rsp_flags,
        eng_rsp_len
      };
    end
  end

  // REQUEST SELECT
  wire        req_valid = prs_rsp_valid || eng_wait_take;
  wire [47:0] req_mac;
  wire        req_vlan;
  wire [15:0] req_tci;
  wire [31:0] req_ip;
  wire [15:0] req_peer_port;
  wire [15:0] req_local_port;
  wire [31:0] req_seq;
  wire [31:0] req_ack;
  wire [ 7:0] req_flags;
  wire [10:0] req_len;

  assign {req_mac, req_vlan, req_tci, req_ip, req_peer_port, req_local_port, req_seq, req_ack,
          req_flags, req_len} = prs_rsp_valid ? {
    prs_rsp_mac,
    prs_rsp_vlan,
    prs_rsp_tci,
    prs_rsp_ip,
    prs_rsp_peer_port,
    prs_rsp_local_port,
    prs_rsp_seq,
    prs_rsp_ack,
    prs_rsp_flags,
    prs_rsp_len
  } : eng_wait_reg;

  // REPLY FIELDS
  // RFC 9293 section 3.10.7.1: SEQ=SEG.ACK when the segment has ACK, otherwise SEQ=0 and
  // ACK=SEG.SEQ+SEG.LEN, with SYN and FIN counted in SEG.LEN.
  wire ack_form = !req_flags[MST_TCP_ACK];
  wire [31:0] seg_end = req_seq + {21'd0, req_len} + {31'd0, req_flags[MST_TCP_SYN]} +
      {31'd0, req_flags[MST_TCP_FIN]};
  wire [15:0] ip_sum;
  wire [15:0] tcp_sum;

  // LOCAL_IP is left out of both sums. The builder adds the address that it places in the
  // header, so a reply that waits across a write of LOCAL_IP keeps its checksums exact.
  mst_csum_csa #(
      .N    (5),
      .WIDTH(16)
  ) u_ip_sum (
      .operands({IP_VERSION_WORD, IP_FLAGS_WORD, IP_TTL_PROTO_WORD, req_ip[31:16], req_ip[15:0]}),
      .sum(ip_sum)
  );

  mst_csum_csa #(
      .N    (5),
      .WIDTH(16)
  ) u_tcp_sum (
      .operands({req_ip[31:16], req_ip[15:0], PSEUDO_PROTO_WORD, req_local_port, req_peer_port}),
      .sum(tcp_sum)
  );

  // BUILT REPLY
  reg               built_valid_reg;
  reg [ENTRY_W-1:0] built_reg;

  always @(posedge clk) begin
    if (rst) begin
      built_valid_reg <= 1'b0;
    end else begin
      built_valid_reg <= req_valid;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      built_reg <= {
        req_mac,
        req_vlan,
        req_tci,
        req_ip,
        req_peer_port,
        req_local_port,
        ack_form ? 32'd0 : req_ack,
        ack_form ? seg_end : 32'd0,
        ack_form ? (FLAG_RST | FLAG_ACK) : FLAG_RST,
        ip_sum,
        tcp_sum
      };
    end
  end

  // LIMIT
  // Only a reply that finds room in the queue asks the limiter, so a full queue takes no grant.
  wire queue_ready;
  wire limit_allow;
  wire limit_request = built_valid_reg && queue_ready;
  wire push = limit_request && limit_allow;

  mst_rate_limit #(
      .LIMIT_W   (16),
      .INTERVAL_W(32)
  ) u_limit (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .cfg_limit   (cfg_rst_limit),
      .cfg_interval(cfg_rst_interval),
      .allow       (limit_allow),
      .request     (limit_request)
  );

  always @(posedge clk) begin
    if (rst) begin
      rsp_cnt_sent    <= 32'd0;
      rsp_cnt_dropped <= 32'd0;
    end else if (built_valid_reg) begin
      if (push) begin
        rsp_cnt_sent <= rsp_cnt_sent + 32'd1;
      end else begin
        rsp_cnt_dropped <= rsp_cnt_dropped + 32'd1;
      end
    end
  end

  // QUEUE
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        1:0] queue_count;
  wire [        1:0] queue_free;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               head_valid;
  wire [ENTRY_W-1:0] head;

  mst_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(queue_ready),
      .s_data (built_reg),
      .m_valid(head_valid),
      .m_ready(bld_rsp_done),
      .m_data (head),
      .count  (queue_count),
      .free   (queue_free)
  );

  // HEAD OWNERSHIP
  // The head stays in the queue from the take until the builder is done with it, and is not
  // offered again in that time.
  reg taken_reg;

  always @(posedge clk) begin
    if (rst) begin
      taken_reg <= 1'b0;
    end else if (bld_rsp_done) begin
      taken_reg <= 1'b0;
    end else if (sch_rsp_take) begin
      taken_reg <= 1'b1;
    end
  end

  assign rsp_pending = head_valid && !taken_reg;
  assign {rsp_mac, rsp_vlan, rsp_tci, rsp_ip, rsp_peer_port, rsp_local_port, rsp_seq, rsp_ack,
          rsp_flags, rsp_ip_sum, rsp_tcp_sum} = head;

endmodule
