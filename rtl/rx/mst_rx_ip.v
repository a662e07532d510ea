// IPv4 header words, receive checksum sums and the realigned TCP word stream.
module mst_rx_ip (
    input wire clk,
    input wire rst,

    // L3 STREAM
    input wire        l3_valid,
    input wire [63:0] l3_data,
    input wire [ 7:0] l3_keep,
    input wire [ 7:0] l3_idx,
    input wire        l3_last,
    input wire        l3_runt,
    input wire        l3_ipv4,

    // L3 HEADER WORDS
    output wire [63:0] l3_word0,
    output wire [63:0] l3_word1,
    output wire [31:0] l3_word2,
    output wire [31:0] l3_word3,
    output wire [10:0] l3_bytes,

    // CHECKSUM SUMS
    output wire        ip_acc_valid,
    output wire [15:0] ip_acc_sum,
    output wire        tcp_acc_valid,
    output wire [15:0] tcp_acc_sum,

    // TCP STREAM
    output wire        tcp_valid,
    output wire [63:0] tcp_data,
    output wire [ 7:0] tcp_keep,
    output wire [ 7:0] tcp_idx,
    output wire        tcp_last,
    output wire        tcp_runt,
    output wire        tcp_payload_ok
);

  `include "mst_defs.vh"

  localparam integer IDX_W = 8;
  localparam integer LEN_W = 11;
  localparam [3:0] HDR_WORDS_MIN = 4'd5;

  function automatic [3:0] lane_count(input [7:0] keep);
    integer lane;
    begin
      lane_count = 4'd0;
      for (lane = 0; lane < 8; lane = lane + 1) begin
        lane_count = lane_count + {3'b000, keep[lane]};
      end
    end
  endfunction

  wire l3_first = l3_valid && (l3_idx == 8'd0) && !l3_last;
  wire l3_end = l3_valid && l3_last;

  // L3 HEADER WORDS
  reg [63:0] l3_word0_reg;
  reg [63:0] l3_word1_reg;
  reg [31:0] l3_word2_reg;
  reg [31:0] l3_word3_reg;
  reg [LEN_W-1:0] l3_bytes_reg;

  always @(posedge clk) begin
    if (l3_valid) begin
      if (l3_first) begin
        l3_word0_reg <= l3_data;
        l3_bytes_reg <= {7'd0, lane_count(l3_keep)};
      end else begin
        l3_bytes_reg <= l3_bytes_reg + {7'd0, lane_count(l3_keep)};
        if (l3_idx == 8'd1) begin
          l3_word1_reg <= l3_data;
        end
        if (l3_idx == 8'd2) begin
          l3_word2_reg <= l3_data[31:0];
        end
        if (l3_idx == 8'd3) begin
          l3_word3_reg <= l3_data[31:0];
        end
      end
    end
  end

  assign l3_word0 = l3_word0_reg;
  assign l3_word1 = l3_word1_reg;
  assign l3_word2 = l3_word2_reg;
  assign l3_word3 = l3_word3_reg;
  assign l3_bytes = l3_bytes_reg;

  wire [3:0] ip_ihl = l3_word0_reg[3:0];
  wire [15:0] ip_total_len = {l3_word0_reg[23:16], l3_word0_reg[31:24]};
  wire [7:0] ip_proto = l3_word1_reg[15:8];
  wire [5:0] ip_hdr_bytes = {ip_ihl, 2'b00};

  // CHECKSUM LANES
  // The IPv4 sum takes the header. The TCP sum takes the source and
  // destination addresses of the pseudo-header straight from the header
  // bytes, then the segment, and the protocol and length are added at the
  // verdict.
  reg [7:0] ip_sum_keep;
  reg [7:0] tcp_sum_keep;
  reg [7:0] segment_keep;
  reg [LEN_W-1:0] lane_pos;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      lane_pos = {l3_idx, lane[2:0]};
      if (l3_idx == 8'd0) begin
        ip_sum_keep[lane]  = l3_keep[lane];
        tcp_sum_keep[lane] = 1'b0;
        segment_keep[lane] = l3_keep[lane];
      end else begin
        ip_sum_keep[lane] = l3_keep[lane] && (lane_pos < {5'd0, ip_hdr_bytes});
        tcp_sum_keep[lane] = l3_keep[lane] &&
            (((lane_pos >= 11'd12) && (lane_pos < 11'd20)) ||
             ((lane_pos >= {5'd0, ip_hdr_bytes}) && ({5'd0, lane_pos} < ip_total_len)));
        segment_keep[lane] = l3_keep[lane] && ({5'd0, lane_pos} < ip_total_len);
      end
    end
  end

  reg        sum_valid_reg;
  reg        sum_first_reg;
  reg        sum_last_reg;
  reg [63:0] sum_data_reg;
  reg [ 7:0] sum_ip_keep_reg;
  reg [ 7:0] sum_tcp_keep_reg;

  always @(posedge clk) begin
    if (rst) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= l3_valid;
    end
  end

  always @(posedge clk) begin
    if (l3_valid) begin
      sum_first_reg    <= l3_first;
      sum_last_reg     <= l3_last && !l3_runt;
      sum_data_reg     <= l3_data;
      sum_ip_keep_reg  <= ip_sum_keep;
      sum_tcp_keep_reg <= tcp_sum_keep;
    end
  end

  mst_csum_acc64 u_ip_sum (
      .clk      (clk),
      .rst      (rst),
      .in_valid (sum_valid_reg),
      .in_first (sum_first_reg),
      .in_last  (sum_last_reg),
      .in_data  (sum_data_reg),
      .in_keep  (sum_ip_keep_reg),
      .out_valid(ip_acc_valid),
      .out_sum  (ip_acc_sum)
  );

  mst_csum_acc64 u_tcp_sum (
      .clk      (clk),
      .rst      (rst),
      .in_valid (sum_valid_reg),
      .in_first (sum_first_reg),
      .in_last  (sum_last_reg),
      .in_data  (sum_data_reg),
      .in_keep  (sum_tcp_keep_reg),
      .out_valid(tcp_acc_valid),
      .out_sum  (tcp_acc_sum)
  );

  // TCP STREAM
  // TCP byte 0 sits in L3 lane 0 or 4, set by the parity of the header length.
  reg [    63:32] hold3_data_reg;
  reg [      7:4] hold3_keep_reg;
  reg             flush_tcp_reg;
  reg [IDX_W-1:0] tcp_count_reg;
  reg             tcp_end_runt_reg;
  reg             tcp_end_ipv4_reg;

  always @(posedge clk) begin
    if (l3_valid) begin
      hold3_data_reg <= l3_data[63:32];
      hold3_keep_reg <= segment_keep[7:4];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flush_tcp_reg <= 1'b0;
    end else begin
      flush_tcp_reg <= l3_end;
    end
  end

  always @(posedge clk) begin
    if (l3_end) begin
      tcp_end_runt_reg <= l3_runt;
      tcp_end_ipv4_reg <= l3_ipv4;
    end
  end

  wire             ihl_odd = ip_ihl[0];
  wire [IDX_W-1:0] tcp_base = {5'd0, ip_ihl[3:1]} + {7'd0, ihl_odd};
  wire             tcp_emit = l3_valid && !l3_first && (l3_idx >= tcp_base) && !l3_last;
  wire             tcp_emit_last = l3_end && !l3_first && (l3_idx >= tcp_base);
  wire             tcp_ok_frame = (ip_ihl >= HDR_WORDS_MIN) && (ip_proto == MST_IPPROTO_TCP);

  reg              tcp_valid_reg;
  reg  [     63:0] tcp_data_reg;
  reg  [      7:0] tcp_keep_reg;
  reg  [IDX_W-1:0] tcp_idx_reg;
  reg              tcp_last_reg;
  reg              tcp_runt_reg;
  reg              tcp_payload_ok_reg;

  always @(posedge clk) begin
    if (rst) begin
      tcp_valid_reg <= 1'b0;
    end else begin
      tcp_valid_reg <= tcp_emit || tcp_emit_last || flush_tcp_reg;
    end
  end

  always @(posedge clk) begin
    if (l3_first) begin
      tcp_count_reg <= {IDX_W{1'b0}};
    end else if (tcp_emit || tcp_emit_last) begin
      tcp_count_reg <= tcp_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (flush_tcp_reg) begin
      tcp_data_reg <= {32'd0, hold3_data_reg[63:32]};
      tcp_keep_reg <= ihl_odd ? {4'd0, hold3_keep_reg[7:4]} : 8'd0;
      tcp_idx_reg <= tcp_count_reg;
      tcp_last_reg <= 1'b1;
      tcp_runt_reg <= tcp_end_runt_reg;
      tcp_payload_ok_reg <= tcp_end_ipv4_reg && tcp_ok_frame;
    end else if (tcp_emit || tcp_emit_last) begin
      tcp_data_reg <= ihl_odd ? {l3_data[31:0], hold3_data_reg[63:32]} : l3_data;
      tcp_keep_reg <= ihl_odd ? {segment_keep[3:0], hold3_keep_reg[7:4]} : segment_keep;
      tcp_idx_reg <= tcp_count_reg;
      tcp_last_reg <= 1'b0;
      tcp_runt_reg <= 1'b0;
      tcp_payload_ok_reg <= l3_ipv4 && tcp_ok_frame;
    end
  end

  assign tcp_valid      = tcp_valid_reg;
  assign tcp_data       = tcp_data_reg;
  assign tcp_keep       = tcp_keep_reg;
  assign tcp_idx        = tcp_idx_reg;
  assign tcp_last       = tcp_last_reg;
  assign tcp_runt       = tcp_runt_reg;
  assign tcp_payload_ok = tcp_payload_ok_reg;

endmodule
