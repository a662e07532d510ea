// Request bits, session flags and event outputs of the session engine.
module mst_tcp_results #(
    parameter integer SESSIONS = 64,
    parameter integer HANDLE_W = 6,
    parameter integer RECORD_W = 684
) (
    input wire clk,
    input wire rst,

    // WRITE-BACK STAGE
    input wire                c_valid,
    input wire [         5:0] c_session,
    input wire [         1:0] c_type,
    input wire [HANDLE_W-1:0] c_handle,
    input wire [        31:0] c_seq,
    input wire [        31:0] c_ack,
    input wire [         7:0] c_flags,
    input wire [        10:0] c_len,
    input wire [RECORD_W-1:0] next_rec,
    input wire                window_changed, // SND.UNA, SND.WND or cwnd moved, or persist stopped

    // ACTIONS OF THE EVENT
    input wire [ 7:0] ctrl_set,
    input wire [ 7:0] ctrl_clr,
    input wire        retx_set,
    input wire        retx_clr,
    input wire        init_valid,
    input wire        bump_valid,
    input wire        rxc_commit,
    input wire [10:0] rxc_trim,
    input wire [10:0] rxc_len,
    input wire [31:0] rxc_seq,
    input wire        reset_stb,
    input wire        cmd_err,
    input wire        closed_reply,
    input wire        state_changed,

    // IMMEDIATE COMMAND ANSWERS
    input wire        imm_ack,
    input wire        imm_err,
    input wire [31:0] imm_rdata,

    // PAYLOAD DECISIONS
    output reg                eng_rxc_valid,
    output reg [HANDLE_W-1:0] eng_rxc_handle,
    output reg                eng_rxc_commit,
    output reg [        10:0] eng_rxc_trim_front,
    output reg [        10:0] eng_rxc_len,
    output reg [        31:0] eng_rxc_seq,

    // COMMAND ANSWERS
    output reg        command_reg_ack,
    output reg [31:0] command_reg_rdata,
    output reg        command_reg_err,

    // SEQUENCE ACCOUNTING
    output reg        eng_una_valid,
    output reg [ 5:0] eng_una_session,
    output reg [31:0] eng_una,
    output reg [31:0] eng_wnd,
    output reg        eng_snd_init_valid,
    output reg [31:0] eng_snd_init,
    output reg        eng_snd_bump_valid,
    output reg [ 5:0] eng_snd_bump_session,

    // REQUESTS AND SESSION STATUS
    output wire [SESSIONS*8-1:0] eng_ctrl_req,
    output reg  [  SESSIONS-1:0] eng_retx_req,
    output reg  [  SESSIONS-1:0] eng_sendable,
    output reg  [  SESSIONS-1:0] eng_data_ok,
    output reg  [  SESSIONS-1:0] eng_closed,
    output reg                   eng_reset_stb,
    output reg  [           5:0] eng_reset_session,
    input  wire [  SESSIONS-1:0] ord_busy,
    input  wire [  SESSIONS-1:0] rtb_host_pending,
    output reg                   eng_evt_valid,
    output reg  [           5:0] eng_evt_session,
    output reg  [           3:0] eng_evt_state,

    // RESET REPLIES FOR CLOSED SESSIONS
    output reg         reply_read,            // tuple port read for the reply
    output reg  [ 5:0] reply_session,
    input  wire [31:0] stb_tuple_peer_ip,
    input  wire [15:0] stb_tuple_peer_port,
    input  wire [15:0] stb_tuple_local_port,
    output reg         eng_rsp_valid,
    output wire [ 5:0] eng_rsp_session,
    output wire [31:0] eng_rsp_peer_ip,
    output wire [15:0] eng_rsp_peer_port,
    output wire [15:0] eng_rsp_local_port,
    output reg  [31:0] eng_rsp_seq,
    output reg  [31:0] eng_rsp_ack,
    output reg  [ 7:0] eng_rsp_flags,
    output reg  [10:0] eng_rsp_len
);

  `include "mst_defs.vh"
  `include "../tcp/mst_tcp_record.vh"

  localparam integer SESSION_W = 6;

  // Only the fields that the outputs carry are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RECORD_W-1:0] unused_next_rec = next_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [3:0] n_state = next_rec[REC_STATE+:4];
  wire [31:0] n_snd_una = next_rec[REC_SND_UNA+:32];
  wire [31:0] n_snd_wnd = next_rec[REC_SND_WND+:32];
  wire [31:0] n_cwnd = next_rec[REC_CWND+:32];

  // REQUEST BITS
  reg [SESSIONS*8-1:0] ctrl_req_reg;
  reg [SESSIONS-1:0] fin_want_reg;
  reg [SESSIONS-1:0] fin_arm_reg;
  reg [SESSIONS-1:0] fin_req_reg;
  genvar g;

  always @(posedge clk) begin
    if (rst) begin
      ctrl_req_reg <= {SESSIONS * 8{1'b0}};
      eng_retx_req <= {SESSIONS{1'b0}};
      fin_want_reg <= {SESSIONS{1'b0}};
      fin_arm_reg  <= {SESSIONS{1'b0}};
      fin_req_reg  <= {SESSIONS{1'b0}};
      eng_sendable <= {SESSIONS{1'b0}};
      eng_data_ok  <= {SESSIONS{1'b0}};
      eng_closed   <= {SESSIONS{1'b1}};
    end else begin
      // FIN waits two cycles clear of ord_busy and the pending host segments, so an
      // ARM taken on the edge that closed the session has raised ord_busy before the FIN shows.
      fin_arm_reg <= fin_want_reg & ~ord_busy & ~rtb_host_pending;
      fin_req_reg <= fin_arm_reg & fin_want_reg & ~ord_busy & ~rtb_host_pending;
      if (c_valid) begin
        ctrl_req_reg[c_session*8+:8] <= (ctrl_req_reg[c_session*8+:8] & ~ctrl_clr) | ctrl_set;
        eng_retx_req[c_session] <= (eng_retx_req[c_session] && !retx_clr) || retx_set;
        fin_want_reg[c_session] <= next_rec[REC_FIN_WANT];
        eng_sendable[c_session] <= (n_state == MST_STATE_ESTABLISHED) ||
            (n_state == MST_STATE_CLOSE_WAIT);
        eng_closed[c_session] <= (n_state == MST_STATE_CLOSED);

        // Orders armed before a close still go out, because the FIN waits for them.
        eng_data_ok[c_session] <= !next_rec[REC_FIN_SENT] &&
            ((n_state == MST_STATE_ESTABLISHED) || (n_state == MST_STATE_CLOSE_WAIT) ||
             (n_state == MST_STATE_FIN_WAIT_1) || (n_state == MST_STATE_CLOSING) ||
             (n_state == MST_STATE_LAST_ACK));
      end
    end
  end

  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_ctrl_req
      assign eng_ctrl_req[g*8+:8] = {ctrl_req_reg[g*8+4+:4], fin_req_reg[g], ctrl_req_reg[g*8+:3]};
    end
  endgenerate

  // The FIN slot of ctrl_req_reg is never read, because fin_req_reg takes its place.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SESSIONS-1:0] unused_fin_slot;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_unused
      assign unused_fin_slot[g] = ctrl_req_reg[g*8+MST_CTRL_FIN];
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENT OUTPUTS
  reg                 una_pend_reg;
  reg                 init_pend_reg;
  reg [SESSION_W-1:0] una_session_reg;
  reg [         31:0] una_reg;
  reg [         31:0] una_snd_wnd_reg;
  reg [         31:0] una_cwnd_reg;
  reg [         31:0] una_iss_reg;

  always @(posedge clk) begin
    if (rst) begin
      eng_rxc_valid      <= 1'b0;
      eng_evt_valid      <= 1'b0;
      eng_reset_stb      <= 1'b0;
      eng_snd_bump_valid <= 1'b0;
      una_pend_reg       <= 1'b0;
      init_pend_reg      <= 1'b0;
      eng_una_valid      <= 1'b0;
      eng_snd_init_valid <= 1'b0;
      command_reg_ack    <= 1'b0;
      command_reg_err    <= 1'b0;
      command_reg_rdata  <= 32'd0;
    end else begin
      eng_rxc_valid      <= c_valid && (c_type == EV_RX);
      eng_evt_valid      <= c_valid && state_changed;
      eng_reset_stb      <= c_valid && reset_stb;
      eng_snd_bump_valid <= c_valid && bump_valid;
      una_pend_reg       <= c_valid && (window_changed || init_valid);
      init_pend_reg      <= c_valid && init_valid;
      eng_una_valid      <= una_pend_reg;
      eng_snd_init_valid <= init_pend_reg;
      command_reg_ack    <= imm_ack || (c_valid && c_type == EV_CMD);
      command_reg_err    <= imm_ack ? imm_err : cmd_err;
      command_reg_rdata  <= imm_ack ? imm_rdata : 32'd0;
    end
    eng_rxc_handle       <= c_handle;
    eng_rxc_commit       <= rxc_commit;
    eng_rxc_trim_front   <= rxc_trim;
    eng_rxc_len          <= rxc_len;
    eng_rxc_seq          <= rxc_seq;
    eng_evt_session      <= c_session;
    eng_evt_state        <= n_state;
    eng_reset_session    <= c_session;
    eng_snd_bump_session <= c_session;
    una_session_reg      <= c_session;
    una_reg              <= n_snd_una;
    una_snd_wnd_reg      <= n_snd_wnd;
    una_cwnd_reg         <= n_cwnd;
    una_iss_reg          <= next_rec[REC_ISS+:32];
    eng_una_session      <= una_session_reg;
    eng_una              <= una_reg;
    eng_wnd              <= (una_snd_wnd_reg < una_cwnd_reg) ? una_snd_wnd_reg : una_cwnd_reg;
    eng_snd_init         <= una_iss_reg + 32'd1;
  end

  // RESET REPLIES FOR CLOSED SESSIONS
  // The addresses of the session are read in the cycle after the decision and leave with the
  // fields of the segment in the next. The fields are held until the next reply, which is at
  // least two cycles later.
  wire reply_taken = c_valid && closed_reply;

  always @(posedge clk) begin
    if (rst) begin
      reply_read    <= 1'b0;
      eng_rsp_valid <= 1'b0;
    end else begin
      reply_read    <= reply_taken;
      eng_rsp_valid <= reply_read;
    end
    if (reply_taken) begin
      reply_session <= c_session;
      eng_rsp_seq   <= c_seq;
      eng_rsp_ack   <= c_ack;
      eng_rsp_flags <= c_flags;
      eng_rsp_len   <= c_len;
    end
  end

  assign eng_rsp_session    = reply_session;
  assign eng_rsp_peer_ip    = stb_tuple_peer_ip;
  assign eng_rsp_peer_port  = stb_tuple_peer_port;
  assign eng_rsp_local_port = stb_tuple_local_port;

endmodule
