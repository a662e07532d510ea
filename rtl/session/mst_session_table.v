// Per-session configuration, ARP cache and header constants for the builder.
module mst_session_table #(
    parameter integer SESSIONS = 64
) (
    input wire clk,
    input wire rst,

    // GLOBAL CONFIGURATION
    input wire [31:0] cfg_local_ip,

    // REGISTER BUS
    input  wire        reg_req,
    input  wire        reg_we,
    input  wire [19:0] reg_addr,
    input  wire [31:0] reg_wdata,
    input  wire [ 3:0] reg_wstrb,
    input  wire        reg_sel_session,
    input  wire        reg_sel_arp,
    output reg         session_reg_ack,
    output reg  [31:0] session_reg_rdata,
    output reg         session_reg_err,
    output reg         arp_reg_ack,
    output reg  [31:0] arp_reg_rdata,
    output reg         arp_reg_err,

    // ENGINE STATUS AND CONFIGURATION PORTS
    input  wire [SESSIONS-1:0] eng_closed,
    output reg  [         5:0] stb_status_session,
    input  wire [         3:0] eng_st_state,
    input  wire [        31:0] eng_st_snd_una,
    input  wire [        31:0] eng_st_rcv_nxt,
    input  wire [        31:0] eng_st_snd_wnd,
    input  wire [        31:0] eng_st_cwnd,
    input  wire [        31:0] eng_st_srtt,
    input  wire [        31:0] eng_st_rto,
    input  wire [        15:0] sms_st_mss,
    input  wire [        31:0] hsc_st_segments,
    input  wire [        31:0] hsc_st_bytes,
    input  wire [        31:0] hsc_st_descriptors,
    input  wire [         5:0] eng_stb_session,
    output reg  [        23:0] stb_eng_quota,
    output reg  [        15:0] stb_eng_mss,
    output reg  [         3:0] stb_eng_wscale,
    output reg                 stb_eng_ts_offer,

    // THROTTLE REGISTERS
    output reg         thr_wr_valid,
    output reg  [ 5:0] thr_wr_session,
    output reg  [ 1:0] thr_wr_sel,
    output reg  [15:0] thr_wr_data,
    output wire [ 5:0] thr_rd_session,
    input  wire        thr_rd_en,
    input  wire        thr_rd_host,
    input  wire [ 9:0] thr_rd_burst,
    input  wire [15:0] thr_rd_period,
    input  wire [ 9:0] thr_rd_tokens,

    // ENGINE TUPLE PORT
    input  wire [ 5:0] eng_tuple_session,
    output reg  [31:0] stb_tuple_peer_ip,
    output reg  [15:0] stb_tuple_peer_port,
    output reg  [15:0] stb_tuple_local_port,

    // ARP REPLIES FROM THE PARSER
    input wire        prs_arp_valid,
    input wire [31:0] prs_arp_ip,
    input wire [47:0] prs_arp_mac,

    // TUPLE CAM WRITES
    output reg        stb_cam_wr_valid,
    output reg [ 5:0] stb_cam_wr_index,
    output reg        stb_cam_wr_valid_bit,
    output reg [31:0] stb_cam_wr_peer_ip,
    output reg [15:0] stb_cam_wr_peer_port,
    output reg [15:0] stb_cam_wr_local_port,
    output reg [11:0] stb_cam_wr_vlan_id,

    output wire [SESSIONS-1:0] stb_spec_mode,
    output wire [SESSIONS-1:0] stb_vlan_on_vec,

    // BUILDER FIRST WORDS
    output wire [SESSIONS*16-1:0] stb_vlan_tci_vec,
    output reg  [ SESSIONS*8-1:0] stb_hop_match,     // session x 8 ARP entries
    output wire [            7:0] stb_arp_valid,
    output wire [          383:0] stb_arp_mac,       // entry x 48

    // BUILDER HEADER PORT
    input  wire [ 5:0] bld_stb_session,
    output reg  [31:0] stb_local_ip,
    output reg  [31:0] stb_peer_ip,
    output reg  [15:0] stb_local_port,
    output reg  [15:0] stb_peer_port,
    output reg  [15:0] stb_ip_sum,
    output reg  [15:0] stb_tcp_sum,
    output reg  [15:0] stb_mss,
    output reg  [ 3:0] stb_wscale,
    output reg         stb_ts_offer
);

  `include "mst_defs.vh"

  localparam integer SESSION_W = 6;
  localparam integer ARP_ENTRIES = 8;
  localparam integer LAST_INDEX = SESSIONS - 1;
  localparam [SESSION_W-1:0] LAST_SESSION = LAST_INDEX[SESSION_W-1:0];

  // SESSION REGISTER OFFSETS
  localparam [7:0] R_PEER_IP = 8'h00;
  localparam [7:0] R_PORTS = 8'h04;  // peer port 31:16, local port 15:0
  localparam [7:0] R_VLAN = 8'h08;  // enable 16, TCI 15:0
  localparam [7:0] R_OPTIONS = 8'h0c;  // timestamps 20, window scale 19:16, MSS 15:0
  localparam [7:0] R_MODE = 8'h10;  // speculative 0
  localparam [7:0] R_RX_QUOTA = 8'h14;
  localparam [7:0] R_NEXT_HOP = 8'h18;  // 0 for a peer on the local link
  localparam [7:0] R_ENABLE = 8'h1c;  // tuple valid in the CAM
  localparam [7:0] R_THR_EN = 8'h20;
  localparam [7:0] R_THR_BURST = 8'h24;  // 1 to 1,023
  localparam [7:0] R_THR_PERIOD = 8'h28;  // 1 to 65,535
  localparam [7:0] R_THR_HOST = 8'h2c;
  localparam [7:0] R_STATE = 8'h40;
  localparam [7:0] R_SND_UNA = 8'h44;
  localparam [7:0] R_RCV_NXT = 8'h48;
  localparam [7:0] R_SND_WND = 8'h4c;
  localparam [7:0] R_CWND = 8'h50;
  localparam [7:0] R_SRTT = 8'h54;
  localparam [7:0] R_RTO = 8'h58;
  localparam [7:0] R_PEER_MAC_LO = 8'h5c;
  localparam [7:0] R_PEER_MAC_HI = 8'h60;
  localparam [7:0] R_SEND_MSS = 8'h64;
  localparam [7:0] R_HOST_SEGMENTS = 8'h68;
  localparam [7:0] R_HOST_BYTES = 8'h6c;
  localparam [7:0] R_HOST_DESCRIPTORS = 8'h70;
  localparam [7:0] R_THR_TOKENS = 8'h74;

  // ARP REGISTER OFFSETS (16 bytes an entry)
  localparam [3:0] A_IP = 4'h0;
  localparam [3:0] A_MAC_LO = 4'h4;
  localparam [3:0] A_MAC_HI = 4'h8;
  localparam [3:0] A_VALID = 4'hc;

  // IPv4 header words other than length, ID and checksum (version and TOS, DF, TTL 64 and TCP)
  localparam [15:0] IP_VERSION_WORD = 16'h4500;
  localparam [15:0] IP_FLAGS_WORD = 16'h4000;
  localparam [15:0] IP_TTL_PROTO_WORD = {8'd64, MST_IPPROTO_TCP};
  localparam [15:0] PSEUDO_PROTO_WORD = {8'd0, MST_IPPROTO_TCP};
  localparam [15:0] DEFAULT_MSS = 16'd536;  // offered for an MSS field of 0

  // CONFIGURATION ARRAYS
  reg [           31:0] peer_ip_mem   [   0:SESSIONS-1];
  reg [           15:0] peer_port_mem [   0:SESSIONS-1];
  reg [           15:0] local_port_mem[   0:SESSIONS-1];
  reg [           16:0] vlan_mem      [   0:SESSIONS-1];
  reg [           20:0] options_mem   [   0:SESSIONS-1];
  reg [           23:0] quota_mem     [   0:SESSIONS-1];
  reg [           31:0] next_hop_mem  [   0:SESSIONS-1];
  reg [           15:0] ip_sum_mem    [   0:SESSIONS-1];
  reg [           15:0] tcp_sum_mem   [   0:SESSIONS-1];
  reg [   SESSIONS-1:0] spec_reg;
  reg [   SESSIONS-1:0] enable_reg;
  reg [ARP_ENTRIES-1:0] arp_valid_reg;
  reg [           31:0] arp_ip_mem    [0:ARP_ENTRIES-1];
  reg [           47:0] arp_mac_mem   [0:ARP_ENTRIES-1];

  assign stb_spec_mode = spec_reg;

  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_vlan_on
      assign stb_vlan_on_vec[g] = vlan_mem[g][16];
      assign stb_vlan_tci_vec[g*16+:16] = vlan_mem[g][15:0];
    end
  endgenerate

  // The register file decodes the region from the upper address bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         19:0] unused_addr = reg_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // REQUEST CAPTURE
  // Every request is answered on the third edge after it, so the status read
  // through the engine port and the header sums of a write are both ready.
  reg                  req_session_reg;
  reg                  req_arp_reg;
  reg                  req_we_reg;
  reg  [          7:0] req_offset_reg;
  reg  [SESSION_W-1:0] req_session_index_reg;
  reg  [         31:0] req_wdata_reg;
  reg  [          3:0] req_wstrb_reg;
  reg                  stage2_session_reg;
  reg                  stage2_arp_reg;
  reg                  stage2_err_reg;
  reg  [         31:0] stage2_rdata_reg;
  reg                  stage2_cam_reg;

  wire [          2:0] arp_index = req_offset_reg[6:4];
  wire [          3:0] arp_offset = req_offset_reg[3:0];
  wire                 arp_offset_ok = !req_offset_reg[7];

  function automatic [31:0] merge(input [31:0] old_word, input [31:0] new_word,
                                  input [3:0] strobes);
    integer lane;
    begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge[lane*8+:8] = strobes[lane] ? new_word[lane*8+:8] : old_word[lane*8+:8];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      req_session_reg <= 1'b0;
      req_arp_reg     <= 1'b0;
    end else begin
      req_session_reg <= reg_req && reg_sel_session;
      req_arp_reg     <= reg_req && reg_sel_arp;
    end
    req_we_reg            <= reg_we;
    req_offset_reg        <= reg_addr[7:0];
    req_session_index_reg <= reg_addr[8+:SESSION_W];
    req_wdata_reg         <= reg_wdata;
    req_wstrb_reg         <= reg_wstrb;
  end

  always @(posedge clk) begin
    stb_status_session <= reg_addr[8+:SESSION_W];
  end

  // The throttle registers its read-back on the edge that samples the request, so a THR_* word
  // is ready in the first stage with the table's own words.
  assign thr_rd_session = reg_addr[8+:SESSION_W];

  // SESSION REGISTER WORDS
  wire [SESSION_W-1:0] rs = req_session_index_reg;
  wire [31:0] word_ports = {peer_port_mem[rs], local_port_mem[rs]};
  wire [31:0] word_vlan = {15'd0, vlan_mem[rs]};
  wire [31:0] word_options = {11'd0, options_mem[rs]};
  wire [31:0] word_quota = {8'd0, quota_mem[rs]};
  wire        config_offset = (req_offset_reg == R_PEER_IP) || (req_offset_reg == R_PORTS) ||
      (req_offset_reg == R_VLAN) || (req_offset_reg == R_OPTIONS) || (req_offset_reg == R_MODE) ||
      (req_offset_reg == R_RX_QUOTA) || (req_offset_reg == R_NEXT_HOP) ||
      (req_offset_reg == R_ENABLE);
  wire        thr_offset = (req_offset_reg == R_THR_EN) || (req_offset_reg == R_THR_BURST) ||
      (req_offset_reg == R_THR_PERIOD) || (req_offset_reg == R_THR_HOST);
  wire config_write_ok = req_we_reg && config_offset && eng_closed[rs];
  wire        cam_offset = (req_offset_reg == R_PEER_IP) || (req_offset_reg == R_PORTS) ||
      (req_offset_reg == R_VLAN) || (req_offset_reg == R_ENABLE);
  reg [31:0] config_rdata;
  reg read_known;

  always @(*) begin
    config_rdata = 32'd0;
    read_known   = 1'b1;
    case (req_offset_reg)
      R_PEER_IP: config_rdata = peer_ip_mem[rs];
      R_PORTS: config_rdata = word_ports;
      R_VLAN: config_rdata = word_vlan;
      R_OPTIONS: config_rdata = word_options;
      R_MODE: config_rdata = {31'd0, spec_reg[rs]};
      R_RX_QUOTA: config_rdata = word_quota;
      R_NEXT_HOP: config_rdata = next_hop_mem[rs];
      R_ENABLE: config_rdata = {31'd0, enable_reg[rs]};
      R_THR_EN: config_rdata = {31'd0, thr_rd_en};
      R_THR_BURST: config_rdata = {22'd0, thr_rd_burst};
      R_THR_PERIOD: config_rdata = {16'd0, thr_rd_period};
      R_THR_HOST: config_rdata = {31'd0, thr_rd_host};
      R_THR_TOKENS: config_rdata = {22'd0, thr_rd_tokens};
      R_STATE, R_SND_UNA, R_RCV_NXT, R_SND_WND, R_CWND, R_SRTT, R_RTO, R_PEER_MAC_LO, R_PEER_MAC_HI,
          R_SEND_MSS, R_HOST_SEGMENTS, R_HOST_BYTES, R_HOST_DESCRIPTORS:
      config_rdata = 32'd0;
      default: read_known = 1'b0;
    endcase
  end

  // Merged words are cut to each field's width.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] merged_word = merge(config_rdata, req_wdata_reg, req_wstrb_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  // THROTTLE WRITES
  // The range check reads the merged field, so strobes that leave a burst or period of 0 are
  // refused as well. The throttle loads a write on the edge after it leaves here, which is the
  // edge before the register port raises the write's response.
  reg thr_value_ok;
  reg [1:0] thr_select;
  reg [15:0] thr_field;

  always @(*) begin
    thr_value_ok = 1'b1;
    thr_select   = MST_THR_SEL_EN;
    thr_field    = {15'd0, merged_word[0]};
    case (req_offset_reg)
      R_THR_BURST: begin
        thr_value_ok = merged_word[MST_THR_COUNT_W-1:0] != {MST_THR_COUNT_W{1'b0}};
        thr_select   = MST_THR_SEL_BURST;
        thr_field    = {6'd0, merged_word[MST_THR_COUNT_W-1:0]};
      end
      R_THR_PERIOD: begin
        thr_value_ok = merged_word[MST_THR_PERIOD_W-1:0] != {MST_THR_PERIOD_W{1'b0}};
        thr_select   = MST_THR_SEL_PERIOD;
        thr_field    = merged_word[MST_THR_PERIOD_W-1:0];
      end
      R_THR_HOST: thr_select = MST_THR_SEL_HOST;
      default: ;
    endcase
  end

  wire thr_write_ok = req_we_reg && thr_offset && thr_value_ok;
  wire write_ok = config_write_ok || thr_write_ok;

  always @(posedge clk) begin
    if (rst) begin
      thr_wr_valid <= 1'b0;
    end else begin
      thr_wr_valid <= req_session_reg && thr_write_ok;
    end
    thr_wr_session <= rs;
    thr_wr_sel     <= thr_select;
    thr_wr_data    <= thr_field;
  end

  // CONFIGURATION WRITES
  wire config_write = req_session_reg && config_write_ok;

  always @(posedge clk) begin
    if (rst) begin
      spec_reg   <= {SESSIONS{1'b0}};
      enable_reg <= {SESSIONS{1'b0}};
    end else if (config_write) begin
      case (req_offset_reg)
        R_MODE:   if (req_wstrb_reg[0]) spec_reg[rs] <= req_wdata_reg[0];
        R_ENABLE: if (req_wstrb_reg[0]) enable_reg[rs] <= req_wdata_reg[0];
        default:  ;
      endcase
    end
  end

  // CONFIGURATION WORDS
  integer index;
  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < SESSIONS; index = index + 1) begin
        peer_ip_mem[index]    <= 32'd0;
        peer_port_mem[index]  <= 16'd0;
        local_port_mem[index] <= 16'd0;
        vlan_mem[index]       <= 17'd0;
        options_mem[index]    <= 21'd0;
        quota_mem[index]      <= 24'd0;
        next_hop_mem[index]   <= 32'd0;
      end
    end else if (config_write) begin
      case (req_offset_reg)
        R_PEER_IP: peer_ip_mem[rs] <= merged_word;
        R_PORTS: begin
          peer_port_mem[rs]  <= merged_word[31:16];
          local_port_mem[rs] <= merged_word[15:0];
        end
        R_VLAN: vlan_mem[rs] <= merged_word[16:0];
        R_OPTIONS: options_mem[rs] <= merged_word[20:0];
        R_RX_QUOTA: quota_mem[rs] <= merged_word[23:0];
        R_NEXT_HOP: next_hop_mem[rs] <= merged_word;
        default: ;
      endcase
    end
  end

  // ARP CACHE
  // A host write and a parser reply in the same cycle are both applied, the
  // reply last, so a reply for the entry's address wins on MAC and valid. A
  // reply skips an entry whose address is written in that cycle, because it
  // was matched against the address that is being replaced. A reply leaves a
  // staged low word in place, so the next high-word write commits the host's
  // whole MAC rather than its high word over the reply's low word.
  reg     [ARP_ENTRIES-1:0] arp_staged_reg;  // a low MAC word waits for its high word
  reg     [           31:0] arp_staged_mem [0:ARP_ENTRIES-1];
  wire    [           31:0] arp_word_mac_lo = arp_mac_mem[arp_index][31:0];
  wire    [           31:0] arp_word_mac_hi = {16'd0, arp_mac_mem[arp_index][47:32]};
  wire    [           31:0] arp_low_pending = arp_staged_reg[arp_index] ?
      arp_staged_mem[arp_index] : arp_word_mac_lo;
  reg     [           31:0] arp_rdata;
  reg     [           31:0] arp_old_word;
  reg                       arp_known;
  integer                   entry;

  always @(*) begin
    arp_rdata = 32'd0;
    arp_known = arp_offset_ok;
    case (arp_offset)
      A_IP: arp_rdata = arp_ip_mem[arp_index];
      A_MAC_LO: arp_rdata = arp_word_mac_lo;
      A_MAC_HI: arp_rdata = arp_word_mac_hi;
      A_VALID: arp_rdata = {31'd0, arp_valid_reg[arp_index]};
      default: arp_known = 1'b0;
    endcase
  end

  // A partial write of the low word merges with the word already staged.
  always @(*) begin
    arp_old_word = arp_rdata;
    if (arp_offset == A_MAC_LO) begin
      arp_old_word = arp_low_pending;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire    [           31:0] arp_merged = merge(arp_old_word, req_wdata_reg, req_wstrb_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      arp_write = req_arp_reg && req_we_reg && arp_known;
  reg     [ARP_ENTRIES-1:0] reply_hits;
  integer                   reply_entry;

  always @(*) begin
    for (reply_entry = 0; reply_entry < ARP_ENTRIES; reply_entry = reply_entry + 1) begin
      reply_hits[reply_entry] = prs_arp_valid && arp_ip_mem[reply_entry] == prs_arp_ip &&
          !(arp_write && arp_offset == A_IP && arp_index == reply_entry[2:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      arp_valid_reg  <= {ARP_ENTRIES{1'b0}};
      arp_staged_reg <= {ARP_ENTRIES{1'b0}};
    end else begin
      if (arp_write && arp_offset == A_VALID) begin
        arp_valid_reg[arp_index] <= arp_merged[0];
      end
      if (arp_write && arp_offset == A_MAC_LO) begin
        arp_staged_reg[arp_index] <= 1'b1;
      end
      if (arp_write && arp_offset == A_MAC_HI) begin
        arp_staged_reg[arp_index] <= 1'b0;
      end
      for (entry = 0; entry < ARP_ENTRIES; entry = entry + 1) begin
        if (reply_hits[entry]) begin
          arp_valid_reg[entry] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (arp_write && arp_offset == A_MAC_LO) begin
      arp_staged_mem[arp_index] <= arp_merged;
    end
  end

  // The high word commits the staged low word with it, on the same edge.
  always @(posedge clk) begin
    if (rst) begin
      for (entry = 0; entry < ARP_ENTRIES; entry = entry + 1) begin
        arp_ip_mem[entry]  <= 32'd0;
        arp_mac_mem[entry] <= 48'd0;
      end
    end else if (arp_write) begin
      case (arp_offset)
        A_IP: arp_ip_mem[arp_index] <= arp_merged;
        A_MAC_HI: arp_mac_mem[arp_index] <= {arp_merged[15:0], arp_low_pending};
        default: ;
      endcase
    end
    if (!rst) begin
      for (entry = 0; entry < ARP_ENTRIES; entry = entry + 1) begin
        if (reply_hits[entry]) begin
          arp_mac_mem[entry] <= prs_arp_mac;
        end
      end
    end
  end

  // NEXT-HOP MATCHES
  // A bit per session and entry tells that the entry holds the session's next hop. It is
  // written on the edge of the address or next hop write itself, so the builder can resolve
  // the peer MAC in a frame's start cycle without a copy that lags the table. Reset leaves
  // every address and next hop at zero, so every bit starts set.
  wire [31:0] written_peer_ip = (req_offset_reg == R_PEER_IP) ? merged_word : peer_ip_mem[rs];
  wire [31:0] written_next_hop = (req_offset_reg == R_NEXT_HOP) ? merged_word : next_hop_mem[rs];
  wire [31:0] written_hop = (written_next_hop == 32'd0) ? written_peer_ip : written_next_hop;
  wire hop_write = config_write && (req_offset_reg == R_PEER_IP || req_offset_reg == R_NEXT_HOP);
  wire arp_ip_write = arp_write && arp_offset == A_IP;
  integer hop_session;

  always @(posedge clk) begin
    if (rst) begin
      stb_hop_match <= {(SESSIONS * ARP_ENTRIES) {1'b1}};
    end else if (hop_write) begin
      for (entry = 0; entry < ARP_ENTRIES; entry = entry + 1) begin
        stb_hop_match[rs*ARP_ENTRIES+entry] <= (written_hop == arp_ip_mem[entry]);
      end
    end else if (arp_ip_write) begin
      for (hop_session = 0; hop_session < SESSIONS; hop_session = hop_session + 1) begin
        stb_hop_match[{hop_session[SESSION_W-1:0], arp_index}] <= (arp_merged == (
            (next_hop_mem[hop_session] == 32'd0) ? peer_ip_mem[hop_session]
            : next_hop_mem[hop_session]));
      end
    end
  end

  assign stb_arp_valid = arp_valid_reg;

  // The lowest valid entry holding the next hop gives the MAC, and no entry gives zero.
  function automatic [47:0] resolve(input [31:0] next_hop, input [31:0] peer_ip,
                                    input [ARP_ENTRIES*32-1:0] ips, input [ARP_ENTRIES*48-1:0] macs,
                                    input [ARP_ENTRIES-1:0] valids);
    reg [31:0] hop;
    integer candidate;
    begin
      hop     = (next_hop == 32'd0) ? peer_ip : next_hop;
      resolve = 48'd0;
      for (candidate = ARP_ENTRIES - 1; candidate >= 0; candidate = candidate - 1) begin
        if (valids[candidate] && ips[candidate*32+:32] == hop) begin
          resolve = macs[candidate*48+:48];
        end
      end
    end
  endfunction

  reg [ARP_ENTRIES*32-1:0] arp_ips;
  reg [ARP_ENTRIES*48-1:0] arp_macs;

  assign stb_arp_mac = arp_macs;

  always @(*) begin
    for (entry = 0; entry < ARP_ENTRIES; entry = entry + 1) begin
      arp_ips[entry*32+:32]  = arp_ip_mem[entry];
      arp_macs[entry*48+:48] = arp_mac_mem[entry];
    end
  end

  // ANSWER STAGE
  reg [SESSION_W-1:0] stage2_index_reg;
  reg [7:0] stage2_offset_reg;
  wire [47:0] stage2_mac = resolve(
      next_hop_mem[stage2_index_reg],
      peer_ip_mem[stage2_index_reg],
      arp_ips,
      arp_macs,
      arp_valid_reg
  );
  reg [31:0] status_rdata;

  always @(*) begin
    case (stage2_offset_reg)
      R_STATE: status_rdata = {28'd0, eng_st_state};
      R_SND_UNA: status_rdata = eng_st_snd_una;
      R_RCV_NXT: status_rdata = eng_st_rcv_nxt;
      R_SND_WND: status_rdata = eng_st_snd_wnd;
      R_CWND: status_rdata = eng_st_cwnd;
      R_SRTT: status_rdata = eng_st_srtt;
      R_RTO: status_rdata = eng_st_rto;
      R_PEER_MAC_LO: status_rdata = stage2_mac[31:0];
      R_PEER_MAC_HI: status_rdata = {16'd0, stage2_mac[47:32]};
      R_SEND_MSS: status_rdata = {16'd0, sms_st_mss};
      R_HOST_SEGMENTS: status_rdata = hsc_st_segments;
      R_HOST_BYTES: status_rdata = hsc_st_bytes;
      R_HOST_DESCRIPTORS: status_rdata = hsc_st_descriptors;
      default: status_rdata = stage2_rdata_reg;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      stage2_session_reg   <= 1'b0;
      stage2_arp_reg       <= 1'b0;
      stage2_cam_reg       <= 1'b0;
      session_reg_ack      <= 1'b0;
      arp_reg_ack          <= 1'b0;
      session_reg_err      <= 1'b0;
      arp_reg_err          <= 1'b0;
      session_reg_rdata    <= 32'd0;
      arp_reg_rdata        <= 32'd0;
    end else begin
      stage2_session_reg   <= req_session_reg;
      stage2_arp_reg       <= req_arp_reg;
      stage2_cam_reg       <= config_write && cam_offset;
      session_reg_ack      <= stage2_session_reg;
      arp_reg_ack          <= stage2_arp_reg;
      session_reg_err      <= stage2_session_reg && stage2_err_reg;
      arp_reg_err          <= stage2_arp_reg && stage2_err_reg;
      session_reg_rdata    <= stage2_session_reg ? status_rdata : 32'd0;
      arp_reg_rdata        <= stage2_arp_reg ? stage2_rdata_reg : 32'd0;
    end
    stage2_index_reg  <= rs;
    stage2_offset_reg <= req_offset_reg;
    if (req_arp_reg) begin
      stage2_err_reg   <= !arp_known;
      stage2_rdata_reg <= req_we_reg ? 32'd0 : arp_rdata;
    end else begin
      stage2_err_reg   <= req_we_reg ? !write_ok : !read_known;
      stage2_rdata_reg <= req_we_reg ? 32'd0 : config_rdata;
    end
  end

  // HEADER SUMS
  // A written session is summed from the written word on the edge of its write, so a frame
  // never takes a new address or port with an old sum. Otherwise a sweep visits one session
  // a cycle, which fills the sums after reset. The local IP is left out here and added at the
  // builder read for the same reason.
  reg [SESSION_W-1:0] sweep_reg;
  wire sum_write = config_write;
  wire [SESSION_W-1:0] sum_index = sum_write ? rs : sweep_reg;
  wire [31:0] sum_peer_ip = sum_write ? written_peer_ip : peer_ip_mem[sum_index];
  wire [15:0] sum_peer_port = (sum_write && req_offset_reg == R_PORTS) ? merged_word[31:16]
      : peer_port_mem[sum_index];
  wire [15:0] sum_local_port = (sum_write && req_offset_reg == R_PORTS) ? merged_word[15:0]
      : local_port_mem[sum_index];
  wire [15:0] ip_sum;
  wire [15:0] tcp_sum;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg <= {SESSION_W{1'b0}};
    end else if (!sum_write) begin
      sweep_reg <= (sweep_reg == LAST_SESSION) ? {SESSION_W{1'b0}} : sweep_reg + 1'b1;
    end
  end

  mst_csum_csa #(
      .N    (5),
      .WIDTH(16)
  ) u_ip_sum (
      .operands({
        IP_VERSION_WORD,
        IP_FLAGS_WORD,
        IP_TTL_PROTO_WORD,
        sum_peer_ip[31:16],
        sum_peer_ip[15:0]
      }),
      .sum(ip_sum)
  );

  mst_csum_csa #(
      .N    (5),
      .WIDTH(16)
  ) u_tcp_sum (
      .operands({
        sum_peer_ip[31:16],
        sum_peer_ip[15:0],
        PSEUDO_PROTO_WORD,
        sum_local_port,
        sum_peer_port
      }),
      .sum(tcp_sum)
  );

  always @(posedge clk) begin
    ip_sum_mem[sum_index]  <= ip_sum;
    tcp_sum_mem[sum_index] <= tcp_sum;
  end

  // TUPLE CAM WRITE
  always @(posedge clk) begin
    if (rst) begin
      stb_cam_wr_valid <= 1'b0;
    end else begin
      stb_cam_wr_valid <= stage2_cam_reg;
    end
    stb_cam_wr_index      <= stage2_index_reg;
    stb_cam_wr_valid_bit  <= enable_reg[stage2_index_reg];
    stb_cam_wr_peer_ip    <= peer_ip_mem[stage2_index_reg];
    stb_cam_wr_peer_port  <= peer_port_mem[stage2_index_reg];
    stb_cam_wr_local_port <= local_port_mem[stage2_index_reg];
    stb_cam_wr_vlan_id    <= vlan_mem[stage2_index_reg][16] ? vlan_mem[stage2_index_reg][11:0] :
        12'd0;
  end

  // ENGINE CONFIGURATION PORT
  wire [15:0] eng_mss_field = options_mem[eng_stb_session][15:0];

  always @(posedge clk) begin
    stb_eng_quota    <= quota_mem[eng_stb_session];
    stb_eng_mss      <= (eng_mss_field == 16'd0) ? DEFAULT_MSS : eng_mss_field;
    stb_eng_wscale   <= options_mem[eng_stb_session][19:16];
    stb_eng_ts_offer <= options_mem[eng_stb_session][20];
  end

  // ENGINE TUPLE PORT
  always @(posedge clk) begin
    stb_tuple_peer_ip    <= peer_ip_mem[eng_tuple_session];
    stb_tuple_peer_port  <= peer_port_mem[eng_tuple_session];
    stb_tuple_local_port <= local_port_mem[eng_tuple_session];
  end

  // BUILDER HEADER PORT
  wire [15:0] bld_mss_field = options_mem[bld_stb_session][15:0];
  wire [15:0] read_ip_sum;
  wire [15:0] read_tcp_sum;

  mst_csum_csa #(
      .N    (3),
      .WIDTH(16)
  ) u_read_ip_sum (
      .operands({ip_sum_mem[bld_stb_session], cfg_local_ip[31:16], cfg_local_ip[15:0]}),
      .sum     (read_ip_sum)
  );

  mst_csum_csa #(
      .N    (3),
      .WIDTH(16)
  ) u_read_tcp_sum (
      .operands({tcp_sum_mem[bld_stb_session], cfg_local_ip[31:16], cfg_local_ip[15:0]}),
      .sum     (read_tcp_sum)
  );

  always @(posedge clk) begin
    stb_local_ip   <= cfg_local_ip;
    stb_peer_ip    <= peer_ip_mem[bld_stb_session];
    stb_local_port <= local_port_mem[bld_stb_session];
    stb_peer_port  <= peer_port_mem[bld_stb_session];
    stb_ip_sum     <= read_ip_sum;
    stb_tcp_sum    <= read_tcp_sum;
    stb_mss        <= (bld_mss_field == 16'd0) ? DEFAULT_MSS : bld_mss_field;
    stb_wscale     <= options_mem[bld_stb_session][19:16];
    stb_ts_offer   <= options_mem[bld_stb_session][20];
  end

endmodule
