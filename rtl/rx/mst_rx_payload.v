// TCP header words, the realigned payload and its rows for the receive FIFO.
module mst_rx_payload (
    input wire clk,
    input wire rst,

    // TCP STREAM
    input wire        tcp_valid,
    input wire [63:0] tcp_data,
    input wire [ 7:0] tcp_keep,
    input wire [ 7:0] tcp_idx,
    input wire        tcp_last,
    input wire        tcp_runt,
    input wire        tcp_payload_ok,

    // TCP HEADER
    output wire [ 15:0] tcp_src_port,
    output wire [ 15:0] tcp_dst_port,
    output wire [ 31:0] tcp_seq,
    output wire [ 31:0] tcp_ack,
    output wire [  3:0] tcp_doff,
    output wire [  7:0] tcp_flags,
    output wire [ 15:0] tcp_wnd,
    output wire [319:0] opt_area,

    // RX FIFO
    output wire         prs_rxf_wr_valid,
    output wire [  6:0] prs_rxf_wr_offset,
    output wire [255:0] prs_rxf_wr_data,
    input  wire [  9:0] rxf_free_rows,
    output wire         prs_rxf_alloc_valid,
    output wire [  6:0] prs_rxf_alloc_rows,
    input  wire         rxf_slot_free,

    // PAYLOAD OUTCOME
    output wire payload_valid,
    output wire payload_alloc,
    output wire payload_overflow
);

  localparam integer IDX_W = 8;
  localparam integer ROW_OFFSET_W = 7;
  localparam integer OPT_BYTES = 40;
  localparam integer OPT_W = OPT_BYTES * 8;
  localparam [3:0] HDR_WORDS_MIN = 4'd5;

  // TCP HEADER WORDS
  wire tcp_word = tcp_valid && (tcp_keep != 8'd0);
  wire tcp_end = tcp_valid && tcp_last;

  reg [63:0] tcp_word0_reg;
  reg [31:0] tcp_ack_reg;
  reg [63:36] tcp_control_reg;
  reg [OPT_W-1:0] opt_area_reg;

  always @(posedge clk) begin
    if (tcp_word) begin
      case (tcp_idx)
        8'd0: tcp_word0_reg <= tcp_data;
        8'd1: begin
          tcp_ack_reg     <= tcp_data[31:0];
          tcp_control_reg <= tcp_data[63:36];
        end
        8'd2: opt_area_reg[31:0] <= tcp_data[63:32];
        8'd3: opt_area_reg[95:32] <= tcp_data;
        8'd4: opt_area_reg[159:96] <= tcp_data;
        8'd5: opt_area_reg[223:160] <= tcp_data;
        8'd6: opt_area_reg[287:224] <= tcp_data;
        8'd7: opt_area_reg[319:288] <= tcp_data[31:0];
        default: begin
        end
      endcase
    end
  end

  assign tcp_src_port = {tcp_word0_reg[7:0], tcp_word0_reg[15:8]};
  assign tcp_dst_port = {tcp_word0_reg[23:16], tcp_word0_reg[31:24]};
  assign tcp_seq = {
    tcp_word0_reg[39:32], tcp_word0_reg[47:40], tcp_word0_reg[55:48], tcp_word0_reg[63:56]
  };
  assign tcp_ack = {tcp_ack_reg[7:0], tcp_ack_reg[15:8], tcp_ack_reg[23:16], tcp_ack_reg[31:24]};
  assign tcp_doff = tcp_control_reg[39:36];
  assign tcp_flags = tcp_control_reg[47:40];
  assign tcp_wnd = {tcp_control_reg[55:48], tcp_control_reg[63:56]};
  assign opt_area = opt_area_reg;

  // PAYLOAD STREAM
  // Payload byte 0 sits in TCP lane 0 or 4, set by the parity of the data offset.
  reg [63:32] hold4_data_reg;
  reg [7:4] hold4_keep_reg;
  reg flush_pay_reg;
  reg pay_end_runt_reg;
  reg pay_end_ok_reg;

  always @(posedge clk) begin
    if (tcp_valid) begin
      hold4_data_reg <= tcp_data[63:32];
      hold4_keep_reg <= tcp_keep[7:4];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flush_pay_reg <= 1'b0;
    end else begin
      flush_pay_reg <= tcp_end;
    end
  end

  wire doff_odd = tcp_doff[0];
  wire [IDX_W-1:0] pay_base = {5'd0, tcp_doff[3:1]} + {7'd0, doff_odd};
  wire pay_emit = tcp_valid && (tcp_idx >= 8'd2) && (tcp_idx >= pay_base);
  wire pay_ok_word = tcp_payload_ok && (tcp_doff >= HDR_WORDS_MIN);

  always @(posedge clk) begin
    if (tcp_end) begin
      pay_end_runt_reg <= tcp_runt;
      pay_end_ok_reg   <= pay_ok_word;
    end
  end

  reg        pay_valid_reg;
  reg [63:0] pay_data_reg;
  reg [ 7:0] pay_keep_reg;
  reg        pay_last_reg;
  reg        pay_runt_reg;
  reg        pay_ok_reg;

  always @(posedge clk) begin
    if (rst) begin
      pay_valid_reg <= 1'b0;
    end else begin
      pay_valid_reg <= pay_emit || flush_pay_reg;
    end
  end

  always @(posedge clk) begin
    if (flush_pay_reg) begin
      pay_data_reg <= {32'd0, hold4_data_reg[63:32]};
      pay_keep_reg <= doff_odd ? {4'd0, hold4_keep_reg[7:4]} : 8'd0;
      pay_last_reg <= 1'b1;
      pay_runt_reg <= pay_end_runt_reg;
      pay_ok_reg   <= pay_end_ok_reg;
    end else if (pay_emit) begin
      pay_data_reg <= doff_odd ? {tcp_data[31:0], hold4_data_reg[63:32]} : tcp_data;
      pay_keep_reg <= doff_odd ? {tcp_keep[3:0], hold4_keep_reg[7:4]} : tcp_keep;
      pay_last_reg <= 1'b0;
      pay_runt_reg <= 1'b0;
      pay_ok_reg   <= pay_ok_word;
    end
  end

  // ROW PACKING
  // Payload goes into 32-byte rows from byte 0 of the segment. A row that
  // would not fit in the free space is not written and marks the segment
  // as dropped, so committed payload is never overwritten.
  reg [191:0] row_data_reg;
  reg [IDX_W-1:0] pay_words_reg;
  reg overflow_reg;
  reg wr_valid_reg;
  reg [ROW_OFFSET_W-1:0] wr_offset_reg;
  reg [255:0] wr_data_reg;
  reg alloc_valid_reg;
  reg [ROW_OFFSET_W-1:0] alloc_rows_reg;
  reg [255:0] row_merge;

  wire pay_word = pay_valid_reg && pay_ok_reg && (pay_keep_reg != 8'd0);
  wire pay_end = pay_valid_reg && pay_last_reg;
  wire [1:0] pay_quarter = pay_words_reg[1:0];
  wire [IDX_W-1:0] pay_words_after = pay_words_reg + {7'd0, pay_word};
  wire row_full_write = pay_word && (pay_quarter == 2'd3);
  wire row_tail_write = pay_end && (pay_words_after[1:0] != 2'd0);
  wire row_write = row_full_write || row_tail_write;
  wire [ROW_OFFSET_W-1:0] write_row = {1'b0, pay_words_reg[IDX_W-1:2]};
  wire row_fits = {3'd0, write_row} < rxf_free_rows;
  wire [ROW_OFFSET_W-1:0] rows_used = {1'b0, pay_words_after[IDX_W-1:2]} +
      {{(ROW_OFFSET_W - 1) {1'b0}}, (pay_words_after[1:0] != 2'd0)};
  wire overflow_now = overflow_reg || (row_write && !row_fits);
  wire alloc_now = pay_end && !pay_runt_reg && (rows_used != {ROW_OFFSET_W{1'b0}}) &&
      !overflow_now && rxf_slot_free;

  always @(*) begin
    row_merge = {64'd0, row_data_reg};
    if (pay_word) begin
      row_merge[{pay_quarter, 6'd0}+:64] = pay_data_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pay_words_reg <= {IDX_W{1'b0}};
      overflow_reg  <= 1'b0;
    end else if (pay_end) begin
      pay_words_reg <= {IDX_W{1'b0}};
      overflow_reg  <= 1'b0;
    end else begin
      pay_words_reg <= pay_words_after;
      overflow_reg  <= overflow_now;
    end
  end

  always @(posedge clk) begin
    if (pay_word) begin
      row_data_reg <= row_merge[191:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg    <= 1'b0;
      alloc_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg    <= row_write && !overflow_now;
      alloc_valid_reg <= alloc_now;
    end
  end

  always @(posedge clk) begin
    if (row_write) begin
      wr_offset_reg <= write_row;
      wr_data_reg   <= row_merge;
    end
    if (pay_end) begin
      alloc_rows_reg <= rows_used;
    end
  end

  assign prs_rxf_wr_valid    = wr_valid_reg;
  assign prs_rxf_wr_offset   = wr_offset_reg;
  assign prs_rxf_wr_data     = wr_data_reg;
  assign prs_rxf_alloc_valid = alloc_valid_reg;
  assign prs_rxf_alloc_rows  = alloc_rows_reg;

  assign payload_valid       = pay_end && !pay_runt_reg;
  assign payload_alloc       = alloc_now;
  assign payload_overflow    = (rows_used != {ROW_OFFSET_W{1'b0}}) && !alloc_now;

endmodule
