// Receive input register, Ethernet header and the realigned L3 word stream.
module mst_rx_eth (
    input wire clk,
    input wire rst,

    // MAC RECEIVE
    input wire        mrx_valid,
    input wire [63:0] mrx_data,
    input wire [ 7:0] mrx_keep,
    input wire        mrx_first,
    input wire        mrx_last,
    input wire        mrx_bad,

    input wire [47:0] cfg_local_mac,

    // FRAME END
    output wire        frame_end,
    output wire        frame_runt,
    output wire        end_dmac_local,
    output wire        end_dmac_bcast,
    output wire        end_ipv4,
    output wire        end_arp,
    output wire        end_bad,
    output wire [11:0] end_vlan_id,
    output wire        end_vlan,
    output wire [15:0] end_tci,
    output wire [47:0] end_smac,

    // L3 STREAM
    output wire        l3_valid,
    output wire [63:0] l3_data,
    output wire [ 7:0] l3_keep,
    output wire [ 7:0] l3_idx,
    output wire        l3_last,
    output wire        l3_runt,
    output wire        l3_ipv4
);

  `include "mst_defs.vh"

  localparam integer IDX_W = 8;
  localparam [IDX_W-1:0] IDX_MAX = {IDX_W{1'b1}};
  localparam [IDX_W-1:0] MIN_LAST_IDX = 8'd7;  // 60-byte frame without FCS
  localparam [47:0] MAC_BROADCAST = 48'hffff_ffff_ffff;

  // INPUT REGISTER
  reg             in_valid_reg;
  reg [     63:0] in_data_reg;
  reg [      7:0] in_keep_reg;
  reg             in_last_reg;
  reg             in_bad_reg;
  reg [IDX_W-1:0] in_idx_reg;
  reg             in_long_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= mrx_valid;
    end
  end

  always @(posedge clk) begin
    if (mrx_valid) begin
      in_data_reg <= mrx_data;
      in_keep_reg <= mrx_keep;
      in_last_reg <= mrx_last;
      in_bad_reg  <= mrx_bad;
      if (mrx_first) begin
        in_idx_reg  <= {IDX_W{1'b0}};
        in_long_reg <= 1'b0;
      end else if (in_idx_reg != IDX_MAX) begin
        in_idx_reg <= in_idx_reg + 1'b1;
      end else begin
        in_long_reg <= 1'b1;
      end
    end
  end

  wire in_word = in_valid_reg;
  wire in_end = in_valid_reg && in_last_reg;

  assign frame_end  = in_end;
  assign frame_runt = in_end && (in_idx_reg < MIN_LAST_IDX);

  // ETHERNET HEADER
  reg [47:0] in_dmac;
  reg        dmac_local_reg;
  reg        dmac_bcast_reg;
  reg        vlan_reg;
  reg [15:0] etype_reg;
  reg [15:0] tci_reg;
  reg [47:0] smac_reg;

  always @(*) begin
    in_dmac = {
      in_data_reg[7:0],
      in_data_reg[15:8],
      in_data_reg[23:16],
      in_data_reg[31:24],
      in_data_reg[39:32],
      in_data_reg[47:40]
    };
  end

  always @(posedge clk) begin
    if (in_word) begin
      if (in_idx_reg == 8'd0) begin
        dmac_local_reg  <= (in_dmac == cfg_local_mac);
        dmac_bcast_reg  <= (in_dmac == MAC_BROADCAST);
        vlan_reg        <= 1'b0;
        etype_reg       <= 16'd0;
        smac_reg[47:32] <= {in_data_reg[55:48], in_data_reg[63:56]};
      end
      if (in_idx_reg == 8'd1) begin
        vlan_reg <= ({in_data_reg[39:32], in_data_reg[47:40]} == MST_ETYPE_VLAN);
        etype_reg <= {in_data_reg[39:32], in_data_reg[47:40]};
        tci_reg <= {in_data_reg[55:48], in_data_reg[63:56]};
        smac_reg[31:0] <= {
          in_data_reg[7:0], in_data_reg[15:8], in_data_reg[23:16], in_data_reg[31:24]
        };
      end
      if (in_idx_reg == 8'd2 && vlan_reg) begin
        etype_reg <= {in_data_reg[7:0], in_data_reg[15:8]};
      end
    end
  end

  // Frame-level facts are copied at the last word, because the next frame
  // overwrites the header registers before this one reaches its verdict.
  reg end_dmac_local_reg;
  reg end_dmac_bcast_reg;
  reg end_ipv4_reg;
  reg end_arp_reg;
  reg end_bad_reg;
  reg [11:0] end_vlan_id_reg;
  reg end_vlan_reg;
  reg [15:0] end_tci_reg;
  reg [47:0] end_smac_reg;
  reg runt_reg;

  always @(posedge clk) begin
    if (in_end) begin
      end_dmac_local_reg <= dmac_local_reg;
      end_dmac_bcast_reg <= dmac_bcast_reg;
      end_ipv4_reg       <= (etype_reg == MST_ETYPE_IPV4);
      end_arp_reg        <= (etype_reg == MST_ETYPE_ARP);
      end_bad_reg        <= in_bad_reg || in_long_reg;
      end_vlan_id_reg    <= vlan_reg ? tci_reg[11:0] : 12'd0;
      end_vlan_reg       <= vlan_reg;
      end_tci_reg        <= tci_reg;
      end_smac_reg       <= smac_reg;
      runt_reg           <= (in_idx_reg < MIN_LAST_IDX);
    end
  end

  assign end_dmac_local = end_dmac_local_reg;
  assign end_dmac_bcast = end_dmac_bcast_reg;
  assign end_ipv4       = end_ipv4_reg;
  assign end_arp        = end_arp_reg;
  assign end_bad        = end_bad_reg;
  assign end_vlan_id    = end_vlan_id_reg;
  assign end_vlan       = end_vlan_reg;
  assign end_tci        = end_tci_reg;
  assign end_smac       = end_smac_reg;

  // L3 STREAM
  // Network byte 0 sits in frame lane 6 (lane 2 behind a VLAN tag), so two
  // consecutive words are merged. One extra word is sent in the cycle after
  // the last frame word and carries the last marker.
  reg [    63:16] hold_data_reg;
  reg [      7:2] hold_keep_reg;
  reg [IDX_W-1:0] hold_idx_reg;
  reg             flush_l3_reg;

  always @(posedge clk) begin
    if (in_word) begin
      hold_data_reg <= in_data_reg[63:16];
      hold_keep_reg <= in_keep_reg[7:2];
      hold_idx_reg  <= in_idx_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flush_l3_reg <= 1'b0;
    end else begin
      flush_l3_reg <= in_end;
    end
  end

  wire [IDX_W-1:0] l3_base = vlan_reg ? 8'd3 : 8'd2;
  wire l3_emit = in_word && (in_idx_reg >= 8'd2) && (!vlan_reg || (in_idx_reg >= 8'd3));
  wire [63:0] l3_merge_data = vlan_reg ? {in_data_reg[15:0], hold_data_reg[63:16]} :
      {in_data_reg[47:0], hold_data_reg[63:48]};
  wire [7:0] l3_merge_keep = vlan_reg ? {in_keep_reg[1:0], hold_keep_reg[7:2]} :
      {in_keep_reg[5:0], hold_keep_reg[7:6]};
  wire [63:0] l3_tail_data = vlan_reg ? {16'd0, hold_data_reg[63:16]} :
      {48'd0, hold_data_reg[63:48]};
  wire [7:0] l3_tail_keep = vlan_reg ? {2'd0, hold_keep_reg[7:2]} : {6'd0, hold_keep_reg[7:6]};

  reg l3_valid_reg;
  reg [63:0] l3_data_reg;
  reg [7:0] l3_keep_reg;
  reg [IDX_W-1:0] l3_idx_reg;
  reg l3_last_reg;
  reg l3_runt_reg;
  reg l3_ipv4_reg;

  always @(posedge clk) begin
    if (rst) begin
      l3_valid_reg <= 1'b0;
    end else begin
      l3_valid_reg <= l3_emit || flush_l3_reg;
    end
  end

  always @(posedge clk) begin
    if (flush_l3_reg) begin
      l3_data_reg <= l3_tail_data;
      l3_keep_reg <= l3_tail_keep;
      l3_idx_reg  <= hold_idx_reg - l3_base + 1'b1;
      l3_last_reg <= 1'b1;
      l3_runt_reg <= runt_reg;
      l3_ipv4_reg <= end_ipv4_reg;
    end else if (l3_emit) begin
      l3_data_reg <= l3_merge_data;
      l3_keep_reg <= l3_merge_keep;
      l3_idx_reg  <= in_idx_reg - l3_base;
      l3_last_reg <= 1'b0;
      l3_runt_reg <= 1'b0;
      l3_ipv4_reg <= (etype_reg == MST_ETYPE_IPV4);
    end
  end

  assign l3_valid = l3_valid_reg;
  assign l3_data  = l3_data_reg;
  assign l3_keep  = l3_keep_reg;
  assign l3_idx   = l3_idx_reg;
  assign l3_last  = l3_last_reg;
  assign l3_runt  = l3_runt_reg;
  assign l3_ipv4  = l3_ipv4_reg;

endmodule
