// Event queues, command registers and issue arbiter of the session engine.
module mst_tcp_intake #(
    parameter integer HANDLE_W = 6,
    parameter integer EVENT_W  = 175
) (
    input wire clk,
    input wire rst,

    // CONFIGURATION
    input wire [ 31:0] cfg_local_ip,
    input wire [127:0] cfg_iss_key,

    // RECEIVE SUMMARIES
    input  wire                prs_sum_valid,
    output wire                prs_sum_ready,
    input  wire [         5:0] prs_sum_session,
    input  wire [        31:0] prs_sum_seq,
    input  wire [        31:0] prs_sum_ack,
    input  wire [         7:0] prs_sum_flags,
    input  wire [        15:0] prs_sum_wnd,
    input  wire [        10:0] prs_sum_len,
    input  wire                prs_sum_mss_valid,
    input  wire [        15:0] prs_sum_mss,
    input  wire                prs_sum_ws_valid,
    input  wire [         3:0] prs_sum_ws,
    input  wire                prs_sum_ts_valid,
    input  wire [        31:0] prs_sum_tsval,
    input  wire [HANDLE_W-1:0] prs_sum_handle,

    // TRANSMIT EVENTS
    input wire        bld_txe_valid,
    input wire [ 5:0] bld_txe_session,
    input wire [ 2:0] bld_txe_kind,
    input wire [ 2:0] bld_txe_ctrl,
    input wire [ 7:0] bld_txe_flags,
    input wire [31:0] bld_txe_seq,
    input wire [10:0] bld_txe_len,
    input wire [31:0] bld_txe_ack,
    input wire [15:0] bld_txe_wnd,
    input wire        bld_txe_good,

    // COMMAND REGISTERS
    input  wire        reg_req,
    input  wire        reg_we,
    input  wire [11:0] reg_offset,
    input  wire [31:0] reg_wdata,
    input  wire [ 3:0] reg_wstrb,
    input  wire        reg_sel_command,
    output reg         imm_ack,          // answer of an access that queues no command
    output reg         imm_err,
    output reg  [31:0] imm_rdata,

    // SESSION TUPLE READ PORT
    input  wire        reply_read,           // a reset reply reads the port
    input  wire [ 5:0] reply_session,
    output wire [ 5:0] eng_tuple_session,
    input  wire [31:0] stb_tuple_peer_ip,
    input  wire [15:0] stb_tuple_peer_port,
    input  wire [15:0] stb_tuple_local_port,

    // TIMER EXPIRIES
    input  wire       tmr_exp_valid,
    output wire       tmr_exp_ready,
    input  wire [5:0] tmr_exp_session,
    input  wire [2:0] tmr_exp_kinds,

    // WRITE-BACK STAGE
    input wire       c_valid,
    input wire [5:0] c_session,

    // ISSUED EVENT
    output wire               issue,         // record read on this edge
    output wire [        5:0] pick_session,
    output reg                s1_valid,
    output reg  [EVENT_W-1:0] s1_event
);

  `include "mst_defs.vh"
  `include "../tcp/mst_tcp_record.vh"

  localparam integer SESSION_W = 6;

  `include "../tcp/mst_tcp_event.vh"

  localparam integer RXQ_W = SESSION_W + 32 + 32 + 8 + 16 + 11 + 1 + 16 + 1 + 4 + 1 + 32 + HANDLE_W;
  localparam integer TXQ_W = SESSION_W + 3 + 3 + 8 + 32 + 11 + 32 + 16 + 1;
  localparam integer QUEUE_DEPTH = 4;

  localparam [11:0] CMD_OFFSET = 12'h000;
  localparam [11:0] ARG_OFFSET = 12'h004;
  localparam integer CMD_SESSION_LSB = 8;
  localparam integer CMD_ISS_BIT = 16;
  localparam integer ISS_MSG_BYTES = 12;  // local IP, local port, peer IP, peer port

  localparam [1:0] HASH_IDLE = 2'd0;
  localparam [1:0] HASH_READ = 2'd1;
  localparam [1:0] HASH_SEND = 2'd2;
  localparam [1:0] HASH_WAIT = 2'd3;

  // INPUT QUEUES
  wire             rxq_valid;
  wire             rxq_ready;
  wire [RXQ_W-1:0] rxq_data;
  wire             txq_valid;
  wire             txq_ready;
  wire [TXQ_W-1:0] txq_data;
  wire             txq_in_ready;
  // Occupancy outputs of the queues are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      2:0] rxq_count;
  wire [      2:0] rxq_free;
  wire [      2:0] txq_count;
  wire [      2:0] txq_free;
  /* verilator lint_on UNUSEDSIGNAL */

  mst_fifo #(
      .WIDTH(RXQ_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_rx_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(prs_sum_valid),
      .s_ready(prs_sum_ready),
      .s_data({
        prs_sum_session,
        prs_sum_seq,
        prs_sum_ack,
        prs_sum_flags,
        prs_sum_wnd,
        prs_sum_len,
        prs_sum_mss_valid,
        prs_sum_mss,
        prs_sum_ws_valid,
        prs_sum_ws,
        prs_sum_ts_valid,
        prs_sum_tsval,
        prs_sum_handle
      }),
      .m_valid(rxq_valid),
      .m_ready(rxq_ready),
      .m_data(rxq_data),
      .count(rxq_count),
      .free(rxq_free)
  );

  mst_fifo #(
      .WIDTH(TXQ_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_tx_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(bld_txe_valid),
      .s_ready(txq_in_ready),
      .s_data({
        bld_txe_session,
        bld_txe_kind,
        bld_txe_ctrl,
        bld_txe_flags,
        bld_txe_seq,
        bld_txe_len,
        bld_txe_ack,
        bld_txe_wnd,
        bld_txe_good
      }),
      .m_valid(txq_valid),
      .m_ready(txq_ready),
      .m_data(txq_data),
      .count(txq_count),
      .free(txq_free)
  );

  // Transmit events carry no ready. The queue cannot fill because the builder
  // ends at most one frame per eight cycles and the pipeline takes one event
  // every two, which the checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_txq_in_ready = txq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // QUEUE FIELDS
  wire [EVB_W-1:0] rx_event;
  wire [EVB_W-1:0] tx_event;
  wire [EVB_W-1:0] cmd_event;
  wire [EVB_W-1:0] tmr_event;

  assign rx_event[EVB_TYPE+:2] = EV_RX;
  assign {
    rx_event[EVB_SESSION+:SESSION_W],
    rx_event[EVB_SEQ+:32],
    rx_event[EVB_ACK+:32],
    rx_event[EVB_FLAGS+:8],
    rx_event[EVB_WND+:16],
    rx_event[EVB_LEN+:11],
    rx_event[EVB_MSS_V],
    rx_event[EVB_MSS+:16],
    rx_event[EVB_WS_V],
    rx_event[EVB_WS+:4],
    rx_event[EVB_TS_V],
    rx_event[EVB_TSVAL+:32],
    rx_event[EVB_HANDLE+:HANDLE_W]
  } = rxq_data;
  assign rx_event[EVB_KIND+:3] = 3'd0;
  assign rx_event[EVB_CTRL+:3] = 3'd0;
  assign rx_event[EVB_GOOD] = 1'b1;

  assign tx_event[EVB_TYPE+:2] = EV_TX;
  assign {
    tx_event[EVB_SESSION+:SESSION_W],
    tx_event[EVB_KIND+:3],
    tx_event[EVB_CTRL+:3],
    tx_event[EVB_FLAGS+:8],
    tx_event[EVB_SEQ+:32],
    tx_event[EVB_LEN+:11],
    tx_event[EVB_ACK+:32],
    tx_event[EVB_WND+:16],
    tx_event[EVB_GOOD]
  } = txq_data;
  assign tx_event[EVB_MSS_V] = 1'b0;
  assign tx_event[EVB_MSS+:16] = 16'd0;
  assign tx_event[EVB_WS_V] = 1'b0;
  assign tx_event[EVB_WS+:4] = 4'd0;
  assign tx_event[EVB_TS_V] = 1'b0;
  assign tx_event[EVB_TSVAL+:32] = 32'd0;
  assign tx_event[EVB_HANDLE+:HANDLE_W] = {HANDLE_W{1'b0}};

  // COMMAND REGISTERS
  reg cmd_pending_reg;
  reg [2:0] cmd_code_reg;
  reg [SESSION_W-1:0] cmd_session_reg;
  reg cmd_iss_valid_reg;
  reg [31:0] cmd_arg_reg;
  reg [31:0] cmd_hash_reg;
  reg [1:0] hash_state_reg;
  reg [31:0] arg_reg;
  wire cmd_write = reg_req && reg_sel_command && reg_we && (reg_offset == CMD_OFFSET);
  wire cmd_taken;
  wire [2:0] write_code = reg_wdata[2:0];
  wire write_needs_hash = (write_code == MST_CMD_LISTEN) ||
      ((write_code == MST_CMD_OPEN) && !reg_wdata[CMD_ISS_BIT]);
  wire hash_s_valid = (hash_state_reg == HASH_SEND);
  wire hash_s_ready;
  wire hash_m_valid;
  wire hash_m_ready = (hash_state_reg == HASH_WAIT);
  wire [63:0] hash_m_hash;
  wire [31:0] arg_merged = {
    reg_wstrb[3] ? reg_wdata[31:24] : arg_reg[31:24],
    reg_wstrb[2] ? reg_wdata[23:16] : arg_reg[23:16],
    reg_wstrb[1] ? reg_wdata[15:8] : arg_reg[15:8],
    reg_wstrb[0] ? reg_wdata[7:0] : arg_reg[7:0]
  };

  // An open whose ISS comes from the hash waits here until F is known, so its
  // write is answered only after the hash.
  always @(posedge clk) begin
    if (rst) begin
      cmd_pending_reg <= 1'b0;
      hash_state_reg  <= HASH_IDLE;
      arg_reg         <= 32'd0;
      imm_ack         <= 1'b0;
      imm_err         <= 1'b0;
      imm_rdata       <= 32'd0;
    end else begin
      imm_ack   <= reg_req && reg_sel_command && !cmd_write;
      imm_err   <= (reg_offset != ARG_OFFSET) && !(reg_offset == CMD_OFFSET && !reg_we);
      imm_rdata <= (reg_offset == ARG_OFFSET) ? arg_reg : 32'd0;
      if (reg_req && reg_sel_command && reg_we && reg_offset == ARG_OFFSET) begin
        arg_reg <= arg_merged;
      end
      if (cmd_write && !write_needs_hash) begin
        cmd_pending_reg <= 1'b1;
      end else if (hash_m_valid && hash_m_ready) begin
        cmd_pending_reg <= 1'b1;
      end else if (cmd_taken) begin
        cmd_pending_reg <= 1'b0;
      end
      case (hash_state_reg)
        HASH_IDLE: if (cmd_write && write_needs_hash) hash_state_reg <= HASH_READ;
        HASH_READ: if (!reply_read) hash_state_reg <= HASH_SEND;
        HASH_SEND:
        if (hash_s_ready) hash_state_reg <= HASH_WAIT;
        else if (reply_read) hash_state_reg <= HASH_READ;
        default: if (hash_m_valid) hash_state_reg <= HASH_IDLE;
      endcase
    end
    if (cmd_write) begin
      cmd_code_reg      <= write_code;
      cmd_session_reg   <= reg_wdata[CMD_SESSION_LSB+:SESSION_W];
      cmd_iss_valid_reg <= reg_wdata[CMD_ISS_BIT];
      cmd_arg_reg       <= arg_reg;
    end
    if (hash_m_valid && hash_m_ready) begin
      cmd_hash_reg <= hash_m_hash[31:0];
    end
  end

  // ISS HASH
  // The tuple port is read in HASH_READ, so its words are ready in HASH_SEND. A reset reply
  // takes the port from the hash, which then reads again. Replies are at least two cycles apart,
  // so the hash always goes on.
  wire [ISS_MSG_BYTES*8-1:0] tuple_bytes = {
    cfg_local_ip, stb_tuple_local_port, stb_tuple_peer_ip, stb_tuple_peer_port
  };
  wire [ISS_MSG_BYTES*8-1:0] hash_message;

  assign eng_tuple_session = reply_read ? reply_session : cmd_session_reg;

  genvar b;
  generate
    for (b = 0; b < ISS_MSG_BYTES; b = b + 1) begin : g_message
      assign hash_message[b*8+:8] = tuple_bytes[(ISS_MSG_BYTES-b)*8-1-:8];
    end
  endgenerate

  // Only F, the low word of the result, enters the ISS.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] unused_hash_high = hash_m_hash[63:32];
  /* verilator lint_on UNUSEDSIGNAL */

  mst_iss_hash #(
      .MSG_BYTES(ISS_MSG_BYTES)
  ) u_iss_hash (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (hash_s_valid),
      .s_ready  (hash_s_ready),
      .s_key    (cfg_iss_key),
      .s_message(hash_message),
      .m_valid  (hash_m_valid),
      .m_ready  (hash_m_ready),
      .m_hash   (hash_m_hash)
  );

  assign cmd_event[EVB_TYPE+:2] = EV_CMD;
  assign cmd_event[EVB_SESSION+:SESSION_W] = cmd_session_reg;
  assign cmd_event[EVB_SEQ+:32] = cmd_arg_reg;
  assign cmd_event[EVB_ACK+:32] = cmd_hash_reg;  // F of an open
  assign cmd_event[EVB_FLAGS+:8] = 8'd0;
  assign cmd_event[EVB_WND+:16] = 16'd0;
  assign cmd_event[EVB_LEN+:11] = 11'd0;
  assign cmd_event[EVB_KIND+:3] = cmd_code_reg;
  assign cmd_event[EVB_CTRL+:3] = 3'd0;
  assign cmd_event[EVB_GOOD] = cmd_iss_valid_reg;
  assign cmd_event[EVB_MSS_V] = 1'b0;
  assign cmd_event[EVB_MSS+:16] = 16'd0;
  assign cmd_event[EVB_WS_V] = 1'b0;
  assign cmd_event[EVB_WS+:4] = 4'd0;
  assign cmd_event[EVB_TS_V] = 1'b0;
  assign cmd_event[EVB_TSVAL+:32] = 32'd0;
  assign cmd_event[EVB_HANDLE+:HANDLE_W] = {HANDLE_W{1'b0}};

  // TIMER EXPIRIES
  assign tmr_event[EVB_TYPE+:2] = EV_TMR;
  assign tmr_event[EVB_SESSION+:SESSION_W] = tmr_exp_session;
  assign tmr_event[EVB_SEQ+:32] = 32'd0;
  assign tmr_event[EVB_ACK+:32] = 32'd0;
  assign tmr_event[EVB_FLAGS+:8] = 8'd0;
  assign tmr_event[EVB_WND+:16] = 16'd0;
  assign tmr_event[EVB_LEN+:11] = 11'd0;
  assign tmr_event[EVB_KIND+:3] = tmr_exp_kinds;
  assign tmr_event[EVB_CTRL+:3] = 3'd0;
  assign tmr_event[EVB_GOOD] = 1'b0;
  assign tmr_event[EVB_MSS_V] = 1'b0;
  assign tmr_event[EVB_MSS+:16] = 16'd0;
  assign tmr_event[EVB_WS_V] = 1'b0;
  assign tmr_event[EVB_WS+:4] = 4'd0;
  assign tmr_event[EVB_TS_V] = 1'b0;
  assign tmr_event[EVB_TSVAL+:32] = 32'd0;
  assign tmr_event[EVB_HANDLE+:HANDLE_W] = {HANDLE_W{1'b0}};

  // ARBITER
  // Summaries first, then transmit events, commands and timer expiries. An
  // event of the session written back in this cycle waits one cycle, because
  // the record read on this edge would miss that write.
  wire [EVB_W-1:0] pick_event = rxq_valid ? rx_event :
                                txq_valid ? tx_event :
                                cmd_pending_reg ? cmd_event : tmr_event;
  wire pick_any = rxq_valid || txq_valid || cmd_pending_reg || tmr_exp_valid;
  wire pick_clash = c_valid && (c_session == pick_session);

  assign pick_session  = pick_event[EVB_SESSION+:SESSION_W];
  assign issue         = pick_any && !s1_valid && !pick_clash && !rst;
  assign rxq_ready     = issue && rxq_valid;
  assign txq_ready     = issue && !rxq_valid && txq_valid;
  assign cmd_taken     = issue && !rxq_valid && !txq_valid && cmd_pending_reg;
  assign tmr_exp_ready = issue && !rxq_valid && !txq_valid && !cmd_pending_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
    s1_event <= pick_event;
  end

endmodule
