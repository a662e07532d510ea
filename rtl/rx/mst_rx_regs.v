// Receive register region with the reply limits, the receive counters and the entry count.
module mst_rx_regs #(
    parameter integer CNT_W = 32
) (
    input wire clk,
    input wire rst,

    // REGISTER BUS
    input  wire        reg_req,
    input  wire        reg_we,
    input  wire [19:0] reg_addr,
    input  wire [31:0] reg_wdata,
    input  wire [ 3:0] reg_wstrb,
    input  wire        reg_sel_rx,
    output reg         rx_reg_ack,
    output reg  [31:0] rx_reg_rdata,
    output reg         rx_reg_err,

    // LIMITS
    output wire [15:0] cfg_cack_limit,
    output wire [31:0] cfg_cack_interval,
    output wire [15:0] cfg_rst_limit,
    output wire [31:0] cfg_rst_interval,

    // REPLY COUNTERS
    input wire [CNT_W-1:0] eng_cnt_cack_sent,
    input wire [CNT_W-1:0] eng_cnt_cack_dropped,
    input wire [CNT_W-1:0] rsp_cnt_sent,
    input wire [CNT_W-1:0] rsp_cnt_dropped,

    // PARSER COUNTERS
    input wire [CNT_W-1:0] prs_cnt_frames,
    input wire [CNT_W-1:0] prs_cnt_runt,
    input wire [CNT_W-1:0] prs_cnt_bad,
    input wire [CNT_W-1:0] prs_cnt_dmac,
    input wire [CNT_W-1:0] prs_cnt_arp_reply,
    input wire [CNT_W-1:0] prs_cnt_arp_request,
    input wire [CNT_W-1:0] prs_cnt_arp_other,
    input wire [CNT_W-1:0] prs_cnt_etype,
    input wire [CNT_W-1:0] prs_cnt_ip_hdr,
    input wire [CNT_W-1:0] prs_cnt_ip_csum,
    input wire [CNT_W-1:0] prs_cnt_frag,
    input wire [CNT_W-1:0] prs_cnt_proto,
    input wire [CNT_W-1:0] prs_cnt_ip_dst,
    input wire [CNT_W-1:0] prs_cnt_tcp_hdr,
    input wire [CNT_W-1:0] prs_cnt_tcp_csum,
    input wire [CNT_W-1:0] prs_cnt_no_session,
    input wire [CNT_W-1:0] prs_cnt_vlan,
    input wire [CNT_W-1:0] prs_cnt_closed,
    input wire [CNT_W-1:0] prs_cnt_fifo_full,
    input wire [CNT_W-1:0] prs_cnt_sum_full,
    input wire [CNT_W-1:0] prs_cnt_accepted,

    // RECEIVE ENTRIES ANSWERED
    input wire dma_rxf_release
);

  // OFFSETS
  localparam [11:0] OFS_CACK_LIMIT = 12'h000;
  localparam [11:0] OFS_CACK_INTERVAL = 12'h004;
  localparam [11:0] OFS_RST_LIMIT = 12'h008;
  localparam [11:0] OFS_RST_INTERVAL = 12'h00c;
  localparam [11:0] OFS_CACK_SENT = 12'h010;
  localparam [11:0] OFS_CACK_DROPPED = 12'h014;
  localparam [11:0] OFS_RST_SENT = 12'h018;
  localparam [11:0] OFS_RST_DROPPED = 12'h01c;
  localparam [11:0] OFS_RX_ENTRIES = 12'h020;
  localparam [11:0] OFS_PARSER = 12'h100;
  localparam integer PARSER_COUNTERS = 21;

  // RESET VALUES
  // RFC 5961 section 7 recommends 10 challenge ACKs in 5 seconds. Ticks are 1 us by default.
  localparam [15:0] CACK_LIMIT_RESET = 16'd10;
  localparam [31:0] CACK_INTERVAL_RESET = 32'd5_000_000;
  localparam [15:0] RST_LIMIT_RESET = 16'd200;
  localparam [31:0] RST_INTERVAL_RESET = 32'd1_000_000;

  reg  [15:0] cack_limit_reg;
  reg  [31:0] cack_interval_reg;
  reg  [15:0] rst_limit_reg;
  reg  [31:0] rst_interval_reg;

  // ENTRY COUNT
  // Counts every step of RX_PROD and is left by rst_bus, which clears RX_PROD, so software can
  // tell after a bus reset which entries of the old ring are complete.
  reg [15:0] rx_entries_reg;

  always @(posedge clk) begin
    if (rst) begin
      rx_entries_reg <= 16'd0;
    end else if (dma_rxf_release) begin
      rx_entries_reg <= rx_entries_reg + 16'd1;
    end
  end

  assign cfg_cack_limit    = cack_limit_reg;
  assign cfg_cack_interval = cack_interval_reg;
  assign cfg_rst_limit     = rst_limit_reg;
  assign cfg_rst_interval  = rst_interval_reg;

  // PARSER COUNTERS IN REGISTER ORDER
  wire [PARSER_COUNTERS*CNT_W-1:0] parser_counts = {
    prs_cnt_accepted,
    prs_cnt_sum_full,
    prs_cnt_fifo_full,
    prs_cnt_closed,
    prs_cnt_vlan,
    prs_cnt_no_session,
    prs_cnt_tcp_csum,
    prs_cnt_tcp_hdr,
    prs_cnt_ip_dst,
    prs_cnt_proto,
    prs_cnt_frag,
    prs_cnt_ip_csum,
    prs_cnt_ip_hdr,
    prs_cnt_etype,
    prs_cnt_arp_other,
    prs_cnt_arp_request,
    prs_cnt_arp_reply,
    prs_cnt_dmac,
    prs_cnt_bad,
    prs_cnt_runt,
    prs_cnt_frames
  };

  // DECODE
  // The register file decodes the region, so only the offset bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] unused_addr = reg_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] offset = {reg_addr[11:2], 2'b00};
  wire [ 7:0] parser_index = offset[9:2] - OFS_PARSER[9:2];
  wire        parser_hit = (offset[11:10] == 2'b00) && (offset >= OFS_PARSER) &&
      (parser_index < PARSER_COUNTERS[7:0]);
  wire [31:0] wmask = {
    {8{reg_wstrb[3]}}, {8{reg_wstrb[2]}}, {8{reg_wstrb[1]}}, {8{reg_wstrb[0]}}
  };
  reg  [31:0] read_value;
  reg         known;
  reg         writable;
  integer     counter;

  always @(*) begin
    read_value = 32'd0;
    known      = 1'b1;
    writable   = 1'b0;
    case (offset)
      OFS_CACK_LIMIT: begin
        read_value[15:0] = cack_limit_reg;
        writable         = 1'b1;
      end
      OFS_CACK_INTERVAL: begin
        read_value = cack_interval_reg;
        writable   = 1'b1;
      end
      OFS_RST_LIMIT: begin
        read_value[15:0] = rst_limit_reg;
        writable         = 1'b1;
      end
      OFS_RST_INTERVAL: begin
        read_value = rst_interval_reg;
        writable   = 1'b1;
      end
      OFS_CACK_SENT:    read_value[CNT_W-1:0] = eng_cnt_cack_sent;
      OFS_CACK_DROPPED: read_value[CNT_W-1:0] = eng_cnt_cack_dropped;
      OFS_RST_SENT:     read_value[CNT_W-1:0] = rsp_cnt_sent;
      OFS_RST_DROPPED:  read_value[CNT_W-1:0] = rsp_cnt_dropped;
      OFS_RX_ENTRIES:   read_value[15:0] = rx_entries_reg;
      default: begin
        known = parser_hit;
        for (counter = 0; counter < PARSER_COUNTERS; counter = counter + 1) begin
          if (parser_index == counter[7:0]) begin
            read_value[CNT_W-1:0] = parser_counts[counter*CNT_W+:CNT_W];
          end
        end
      end
    endcase
  end

  wire access = reg_req && reg_sel_rx;
  wire error = !known || (reg_we && !writable);
  wire store = access && reg_we && !error;
  wire [31:0] write_value = (read_value & ~wmask) | (reg_wdata & wmask);

  // LIMIT REGISTERS AND ANSWER
  always @(posedge clk) begin
    if (rst) begin
      cack_limit_reg    <= CACK_LIMIT_RESET;
      cack_interval_reg <= CACK_INTERVAL_RESET;
      rst_limit_reg     <= RST_LIMIT_RESET;
      rst_interval_reg  <= RST_INTERVAL_RESET;
      rx_reg_ack        <= 1'b0;
      rx_reg_err        <= 1'b0;
      rx_reg_rdata      <= 32'd0;
    end else begin
      rx_reg_ack   <= access;
      rx_reg_err   <= access && error;
      rx_reg_rdata <= (access && !reg_we && !error) ? read_value : 32'd0;
      if (store) begin
        case (offset)
          OFS_CACK_LIMIT:    cack_limit_reg <= write_value[15:0];
          OFS_CACK_INTERVAL: cack_interval_reg <= write_value;
          OFS_RST_LIMIT:     rst_limit_reg <= write_value[15:0];
          OFS_RST_INTERVAL:  rst_interval_reg <= write_value;
          default:           ;
        endcase
      end
    end
  end

endmodule
