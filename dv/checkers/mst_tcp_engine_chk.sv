// Bound assertions of the session engine.
module mst_tcp_engine_chk #(
    parameter int SESSIONS = 64
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  prs_sum_valid,
    input logic                  prs_sum_ready,
    input logic                  bld_txe_valid,
    input logic                  txq_in_ready,
    input logic                  eng_rxc_valid,
    input logic                  issue,
    input logic                  pick_clash,
    input logic                  reg_req,
    input logic                  reg_sel_command,
    input logic                  command_reg_ack,
    input logic                  eng_reset_stb,
    input logic                  eng_evt_valid,
    input logic                  eng_una_valid,
    input logic [SESSIONS*8-1:0] eng_ctrl_req,
    input logic [  SESSIONS-1:0] ord_busy,
    input logic [  SESSIONS-1:0] rtb_host_pending,
    input logic [  SESSIONS-1:0] eng_sendable,
    input logic [  SESSIONS-1:0] eng_closed,
    input logic                  sample_valid_reg,
    input logic [           5:0] sample_session_reg,
    input logic                  c_valid_reg,
    input logic [           3:0] c_state,
    input logic [           3:0] n_state,
    input logic [          31:0] c_radv,
    input logic [          31:0] n_radv,
    input logic                  wnd_valid_reg,
    input logic                  wnd_syn_reg,
    input logic [          31:0] wnd_rcv_nxt_reg,
    input logic [          31:0] wnd_radv_reg,
    input logic [           3:0] wnd_scale_reg,
    input logic [          15:0] wnd_field,
    input logic [           1:0] hash_state_reg,
    input logic                  cmd_pending_reg,
    input logic                  hash_m_valid
);

  localparam int FIN_KIND = 3;

  // QUEUE SIZING
  a_summary_taken :
  assert property (@(posedge clk) disable iff ($sampled(rst)) prs_sum_valid |-> prs_sum_ready)
  else $error("receive summary refused");

  a_txe_taken :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_txe_valid |-> txq_in_ready)
  else $error("transmit event queue overflow");

  // PIPELINE CADENCE
  a_issue_cadence :
  assert property (@(posedge clk) disable iff ($sampled(rst)) issue |=> !issue)
  else $error("two events issued back to back");

  a_no_clash :
  assert property (@(posedge clk) disable iff ($sampled(rst)) issue |-> !pick_clash)
  else $error("event issued against an unforwarded write");

  // ONE DECISION PER SUMMARY
  int summaries_open;
  always_ff @(posedge clk) begin
    if (rst) begin
      summaries_open <= 0;
    end else begin
      summaries_open <= summaries_open + int'(prs_sum_valid && prs_sum_ready) - int'(eng_rxc_valid);
    end
  end

  a_decision_owed :
  assert property (@(posedge clk) disable iff ($sampled(rst)) eng_rxc_valid |-> summaries_open > 0)
  else $error("payload decision without a summary");

  a_decisions_bounded :
  assert property (@(posedge clk) disable iff ($sampled(rst)) summaries_open <= 8)
  else $error("summaries wait without decisions");

  // ONE ANSWER PER COMMAND REQUEST
  logic request_open;
  always_ff @(posedge clk) begin
    if (rst) begin
      request_open <= 1'b0;
    end else if (reg_req && reg_sel_command) begin
      request_open <= 1'b1;
    end else if (command_reg_ack) begin
      request_open <= 1'b0;
    end
  end

  a_ack_owed :
  assert property (@(posedge clk) disable iff ($sampled(rst)) command_reg_ack |-> request_open)
  else $error("command ack without a request");

  a_one_request :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (reg_req && reg_sel_command) |-> !request_open)
  else $error("second command request before the ack");

  // OPENS HELD FOR THE ISS HASH
  a_open_held :
  assert property (@(posedge clk) disable iff ($sampled(rst)) hash_state_reg != 2'd0 |-> !cmd_pending_reg)
  else $error("command queued while its hash runs");

  a_hash_awaited :
  assert property (@(posedge clk) disable iff ($sampled(rst)) hash_m_valid |-> hash_state_reg == 2'd3)
  else $error("hash result with no open waiting for it");

  // PULSES
  a_reset_pulse :
  assert property (@(posedge clk) disable iff ($sampled(rst)) eng_reset_stb |=> !eng_reset_stb)
  else $error("session reset strobe longer than one cycle");

  // FIN HELD WHILE ORDERS OR HOST SEGMENTS ARE OPEN
  logic [SESSIONS-1:0] fin_bits;
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) fin_bits[s] = eng_ctrl_req[s*8+FIN_KIND];
  end

  a_fin_hold :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (fin_bits & $past(ord_busy)) == '0)
  else $error("FIN requested while an order is open");

  a_fin_host_hold :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (fin_bits & $past(rtb_host_pending)) == '0)
  else $error("FIN requested while host segments wait");

  // SESSION FLAGS
  a_sendable_open :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (eng_sendable & eng_closed) == '0)
  else $error("closed session marked sendable");

  // The estimator has no forwarding, so samples of one session are four cycles apart.
  a_sample_spacing :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sample_valid_reg |->
                   !($past(sample_valid_reg, 1) && $past(sample_session_reg, 1) == sample_session_reg) &&
                   !($past(sample_valid_reg, 2) && $past(sample_session_reg, 2) == sample_session_reg) &&
                   !($past(sample_valid_reg, 3) && $past(sample_session_reg, 3) == sample_session_reg))
  else $error("RTT samples of one session too close");

  // RECEIVE WINDOW
  // Within a connection the right edge shown to the peer only moves right. An open command
  // clears the record and the SYN of the peer turns the offset of a pure SYN into an edge, so
  // both are left out.
  localparam logic [3:0] ST_SYN_RCVD = 4'd3;
  localparam logic [3:0] ST_TIME_WAIT = 4'd10;
  logic [31:0] radv_step;
  logic [31:0] shown_edge;
  logic [31:0] shown_behind;
  logic [31:0] round_limit;
  logic [31:0] radv_ahead;

  always_comb begin
    radv_step    = n_radv - c_radv;
    radv_ahead   = wnd_radv_reg - wnd_rcv_nxt_reg;
    shown_edge   = wnd_rcv_nxt_reg + ({16'd0, wnd_field} << wnd_scale_reg);
    shown_behind = wnd_radv_reg - shown_edge;
    round_limit  = (32'd1 << wnd_scale_reg) - 32'd1;
  end

  a_radv_never_left :
  assert property (@(posedge clk) disable iff ($sampled(rst))
                   (c_valid_reg && c_state >= ST_SYN_RCVD && c_state <= ST_TIME_WAIT &&
                    n_state >= ST_SYN_RCVD) |-> !radv_step[31])
  else $error("R.adv moved left");

  // A window kept at R.adv may show up to one scale unit less, because the field rounds down.
  a_edge_never_left :
  assert property (@(posedge clk) disable iff ($sampled(rst))
                   (wnd_valid_reg && !wnd_syn_reg && !radv_ahead[31]) |->
                   (shown_behind[31] || shown_behind <= round_limit))
  else $error("advertised right edge left of R.adv by more than the rounding");

  // OUTPUTS QUIET AFTER RESET
  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !eng_rxc_valid && !eng_evt_valid && !eng_reset_stb &&
                   !eng_una_valid && !command_reg_ack && eng_ctrl_req == '0)
  else $error("engine output active right after reset");

endmodule

// Signals of the intake, the mirrors and the estimator are taken from their instances.
bind mst_tcp_engine mst_tcp_engine_chk #(
    .SESSIONS(SESSIONS)
) u_chk (
    .*,
    .txq_in_ready      (u_intake.txq_in_ready),
    .pick_clash        (u_intake.pick_clash),
    .hash_state_reg    (u_intake.hash_state_reg),
    .cmd_pending_reg   (u_intake.cmd_pending_reg),
    .hash_m_valid      (u_intake.hash_m_valid),
    .sample_valid_reg  (u_rtt.sample_valid_reg),
    .sample_session_reg(u_rtt.sample_session_reg),
    .wnd_valid_reg     (u_mirror.wnd_valid_reg),
    .wnd_syn_reg       (u_mirror.wnd_syn_reg),
    .wnd_rcv_nxt_reg   (u_mirror.wnd_rcv_nxt_reg),
    .wnd_radv_reg      (u_mirror.wnd_radv_reg),
    .wnd_scale_reg     (u_mirror.wnd_scale_reg),
    .wnd_field         (u_mirror.wnd_field)
);
