// Session engine: one read-modify-write pipeline over the per-session TCP state.
module mst_tcp_engine #(
    parameter integer SESSIONS = 64,
    parameter integer HANDLE_W = 6
) (
    input wire clk,
    input wire rst,

    // GLOBAL CONFIGURATION
    input wire [ 15:0] cfg_tick_cycles,
    input wire [ 15:0] cfg_ts_prescale,
    input wire [ 31:0] cfg_rto_init,        // timer ticks
    input wire [ 31:0] cfg_rto_min,
    input wire [ 31:0] cfg_rto_max,
    input wire [ 31:0] cfg_delack_ticks,    // timer ticks
    input wire [ 31:0] cfg_keepalive_idle,  // timestamp ticks, 0 disables
    input wire [ 31:0] cfg_msl_ticks,       // timestamp ticks
    input wire [  3:0] cfg_syn_retries,
    input wire [ 15:0] cfg_cack_limit,
    input wire [ 31:0] cfg_cack_interval,   // timer ticks
    input wire [ 31:0] cfg_local_ip,
    input wire [127:0] cfg_iss_key,         // byte i in bits 8i+7:8i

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
    input  wire [        31:0] prs_sum_tsecr,
    input  wire [HANDLE_W-1:0] prs_sum_handle,

    // PAYLOAD DECISIONS
    output wire                eng_rxc_valid,
    output wire [HANDLE_W-1:0] eng_rxc_handle,
    output wire                eng_rxc_commit,
    output wire [        10:0] eng_rxc_trim_front,
    output wire [        10:0] eng_rxc_len,
    output wire [        31:0] eng_rxc_seq,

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
    input wire [31:0] bld_txe_tsval,
    input wire        bld_txe_good,
    input wire [15:0] bld_txe_psum,

    // COMMAND REGISTERS
    input  wire        reg_req,
    input  wire        reg_we,
    input  wire [19:0] reg_addr,
    input  wire [31:0] reg_wdata,
    input  wire [ 3:0] reg_wstrb,
    input  wire        reg_sel_command,
    output wire        command_reg_ack,
    output wire [31:0] command_reg_rdata,
    output wire        command_reg_err,

    // SESSION TUPLE READ PORT
    output wire [ 5:0] eng_tuple_session,
    input  wire [31:0] stb_tuple_peer_ip,
    input  wire [15:0] stb_tuple_peer_port,
    input  wire [15:0] stb_tuple_local_port,

    // SESSION CONFIGURATION READ PORT
    output wire [ 5:0] eng_stb_session,
    input  wire [23:0] stb_eng_quota,
    input  wire [15:0] stb_eng_mss,
    input  wire [ 3:0] stb_eng_wscale,
    input  wire        stb_eng_ts_offer,

    // SEQUENCE ACCOUNTING
    output wire [ 5:0] eng_sqa_session,
    input  wire [31:0] sqa_snd_nxt,
    output wire        eng_una_valid,
    output wire [ 5:0] eng_una_session,
    output wire [31:0] eng_una,
    output wire [31:0] eng_wnd,
    output wire        eng_snd_init_valid,
    output wire [31:0] eng_snd_init,
    output wire        eng_snd_bump_valid,
    output wire [ 5:0] eng_snd_bump_session,

    // REQUESTS AND SESSION STATUS
    output wire [SESSIONS*8-1:0] eng_ctrl_req,
    output wire [  SESSIONS-1:0] eng_retx_req,
    output wire [  SESSIONS-1:0] eng_sendable,
    output wire [  SESSIONS-1:0] eng_data_ok,
    output wire [  SESSIONS-1:0] eng_closed,
    output wire                  eng_reset_stb,
    output wire [           5:0] eng_reset_session,
    input  wire [  SESSIONS-1:0] ord_busy,
    input  wire [  SESSIONS-1:0] rtb_host_pending,
    output wire                  eng_evt_valid,
    output wire [           5:0] eng_evt_session,
    output wire [           3:0] eng_evt_state,

    // BUILDER VIEW PORT
    output wire [SESSIONS-1:0] eng_ts_on_vec,
    input  wire [         5:0] bld_eng_session,
    output wire [        31:0] eng_rcv_nxt,
    output wire [        15:0] eng_rcv_wnd,
    output wire [        31:0] eng_ts_recent,
    output wire                eng_ts_on,
    output wire [        31:0] eng_snd_una,
    output wire [         3:0] eng_state,
    output wire [        31:0] eng_iss,
    output wire [        15:0] eng_mss,
    output wire                eng_fin_sent,
    output wire                eng_snd_wscale_ok,
    output wire                eng_rst_reply,
    output wire                eng_rst_ack_form,
    output wire [        31:0] eng_rst_seq,

    // SEND MSS WRITES
    output wire        eng_mss_wr_valid,
    output wire [ 5:0] eng_mss_wr_session,
    output wire [15:0] eng_mss_wr_mss,
    output wire        eng_mss_wr_ts,
    output wire        eng_mss_wr_open,     // ESTABLISHED or CLOSE-WAIT

    // STATUS READ PORT
    input  wire [ 5:0] stb_status_session,
    output wire [ 3:0] eng_st_state,
    output wire [31:0] eng_st_snd_una,
    output wire [31:0] eng_st_rcv_nxt,
    output wire [31:0] eng_st_snd_wnd,
    output wire [31:0] eng_st_cwnd,
    output wire [31:0] eng_st_srtt,         // SRTT x 8, timer ticks
    output wire [31:0] eng_st_rto,

    // RESET REPLIES FOR CLOSED SESSIONS
    output wire        eng_rsp_valid,
    output wire [ 5:0] eng_rsp_session,
    output wire [31:0] eng_rsp_peer_ip,
    output wire [15:0] eng_rsp_peer_port,
    output wire [15:0] eng_rsp_local_port,
    output wire [31:0] eng_rsp_seq,
    output wire [31:0] eng_rsp_ack,
    output wire [ 7:0] eng_rsp_flags,
    output wire [10:0] eng_rsp_len,

    // CHALLENGE ACK COUNTERS
    output reg [31:0] eng_cnt_cack_sent,
    output reg [31:0] eng_cnt_cack_dropped,

    // TIMESTAMP CLOCK AND TIMER TICK
    output wire [31:0] ts_clock,
    output wire        tmr_tick
);

  `include "mst_defs.vh"
  `include "../tcp/mst_tcp_record.vh"

  localparam integer SESSION_W = 6;
  localparam integer SAMPLE_W = 28;

  `include "../tcp/mst_tcp_event.vh"

  // TSecr is not used because RTT samples follow Karn's rule. The TSval and
  // payload sum of a transmit event are for other units.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] unused_tsecr = prs_sum_tsecr;
  wire [31:0] unused_txe_tsval = bld_txe_tsval;
  wire [15:0] unused_txe_psum = bld_txe_psum;
  /* verilator lint_on UNUSEDSIGNAL */

  // CONFIGURATION REGISTERS
  // The global settings are registered once here, so no path starts at the
  // register file's outputs.
  reg  [31:0] rto_init_reg;
  reg  [31:0] rto_min_reg;
  reg  [31:0] rto_max_reg;
  reg  [31:0] delack_ticks_reg;
  reg  [31:0] keepalive_idle_reg;
  reg  [31:0] two_msl_reg;
  reg  [ 3:0] syn_retries_reg;
  reg         keepalive_on_reg;
  reg  [15:0] cack_limit_reg;
  reg  [31:0] cack_interval_reg;

  always @(posedge clk) begin
    if (rst) begin
      rto_init_reg       <= 32'd0;
      rto_min_reg        <= 32'd0;
      rto_max_reg        <= 32'd0;
      delack_ticks_reg   <= 32'd0;
      keepalive_idle_reg <= 32'd0;
      two_msl_reg        <= 32'd0;
      syn_retries_reg    <= 4'd0;
      keepalive_on_reg   <= 1'b0;
      cack_limit_reg     <= 16'd0;
      cack_interval_reg  <= 32'd0;
    end else begin
      rto_init_reg       <= cfg_rto_init;
      rto_min_reg        <= cfg_rto_min;
      rto_max_reg        <= cfg_rto_max;
      delack_ticks_reg   <= cfg_delack_ticks;
      keepalive_idle_reg <= cfg_keepalive_idle;
      two_msl_reg        <= cfg_msl_ticks << 1;
      syn_retries_reg    <= cfg_syn_retries;
      keepalive_on_reg   <= (cfg_keepalive_idle != 32'd0);
      cack_limit_reg     <= cfg_cack_limit;
      cack_interval_reg  <= cfg_cack_interval;
    end
  end

  // TIMERS
  wire                 tmr_exp_valid;
  wire                 tmr_exp_ready;
  wire [SESSION_W-1:0] tmr_exp_session;
  wire [          2:0] tmr_exp_kinds;
  wire [         31:0] tmr_now;
  wire [         31:0] iss_clock;
  wire                 tmr_scan_valid;
  wire [SESSION_W-1:0] tmr_scan_session;
  wire                 eng_scan_rto_on;
  wire [         31:0] eng_scan_rto_dl;
  wire                 eng_scan_delack_on;
  wire [         31:0] eng_scan_delack_dl;
  wire                 eng_scan_idle_on;
  wire [         31:0] eng_scan_idle_dl;

  mst_timers #(
      .SESSIONS(SESSIONS)
  ) u_timers (
      .clk               (clk),
      .rst               (rst),
      .cfg_tick_cycles   (cfg_tick_cycles),
      .cfg_ts_prescale   (cfg_ts_prescale),
      .tmr_now           (tmr_now),
      .tmr_tick          (tmr_tick),
      .ts_clock          (ts_clock),
      .iss_clock         (iss_clock),
      .tmr_scan_valid    (tmr_scan_valid),
      .tmr_scan_session  (tmr_scan_session),
      .eng_scan_rto_on   (eng_scan_rto_on),
      .eng_scan_rto_dl   (eng_scan_rto_dl),
      .eng_scan_delack_on(eng_scan_delack_on),
      .eng_scan_delack_dl(eng_scan_delack_dl),
      .eng_scan_idle_on  (eng_scan_idle_on),
      .eng_scan_idle_dl  (eng_scan_idle_dl),
      .tmr_exp_valid     (tmr_exp_valid),
      .tmr_exp_ready     (tmr_exp_ready),
      .tmr_exp_session   (tmr_exp_session),
      .tmr_exp_kinds     (tmr_exp_kinds)
  );

  // EVENT INTAKE
  reg                  c_valid_reg;
  reg  [    EVB_W-1:0] c_event_reg;
  wire [SESSION_W-1:0] c_session = c_event_reg[EVB_SESSION+:SESSION_W];
  wire                 imm_ack;
  wire                 imm_err;
  wire [         31:0] imm_rdata;
  wire                 issue;
  wire [SESSION_W-1:0] pick_session;
  wire                 s1_valid;
  wire [    EVB_W-1:0] s1_event;
  wire                 reply_read;
  wire [SESSION_W-1:0] reply_session;

  mst_tcp_intake #(
      .HANDLE_W(HANDLE_W),
      .EVENT_W (EVB_W)
  ) u_intake (
      .clk                 (clk),
      .rst                 (rst),
      .cfg_local_ip        (cfg_local_ip),
      .cfg_iss_key         (cfg_iss_key),
      .prs_sum_valid       (prs_sum_valid),
      .prs_sum_ready       (prs_sum_ready),
      .prs_sum_session     (prs_sum_session),
      .prs_sum_seq         (prs_sum_seq),
      .prs_sum_ack         (prs_sum_ack),
      .prs_sum_flags       (prs_sum_flags),
      .prs_sum_wnd         (prs_sum_wnd),
      .prs_sum_len         (prs_sum_len),
      .prs_sum_mss_valid   (prs_sum_mss_valid),
      .prs_sum_mss         (prs_sum_mss),
      .prs_sum_ws_valid    (prs_sum_ws_valid),
      .prs_sum_ws          (prs_sum_ws),
      .prs_sum_ts_valid    (prs_sum_ts_valid),
      .prs_sum_tsval       (prs_sum_tsval),
      .prs_sum_handle      (prs_sum_handle),
      .bld_txe_valid       (bld_txe_valid),
      .bld_txe_session     (bld_txe_session),
      .bld_txe_kind        (bld_txe_kind),
      .bld_txe_ctrl        (bld_txe_ctrl),
      .bld_txe_flags       (bld_txe_flags),
      .bld_txe_seq         (bld_txe_seq),
      .bld_txe_len         (bld_txe_len),
      .bld_txe_ack         (bld_txe_ack),
      .bld_txe_wnd         (bld_txe_wnd),
      .bld_txe_good        (bld_txe_good),
      .reg_req             (reg_req),
      .reg_we              (reg_we),
      .reg_offset          (reg_addr[11:0]),
      .reg_wdata           (reg_wdata),
      .reg_wstrb           (reg_wstrb),
      .reg_sel_command     (reg_sel_command),
      .imm_ack             (imm_ack),
      .imm_err             (imm_err),
      .imm_rdata           (imm_rdata),
      .reply_read          (reply_read),
      .reply_session       (reply_session),
      .eng_tuple_session   (eng_tuple_session),
      .stb_tuple_peer_ip   (stb_tuple_peer_ip),
      .stb_tuple_peer_port (stb_tuple_peer_port),
      .stb_tuple_local_port(stb_tuple_local_port),
      .tmr_exp_valid       (tmr_exp_valid),
      .tmr_exp_ready       (tmr_exp_ready),
      .tmr_exp_session     (tmr_exp_session),
      .tmr_exp_kinds       (tmr_exp_kinds),
      .c_valid             (c_valid_reg),
      .c_session           (c_session),
      .issue               (issue),
      .pick_session        (pick_session),
      .s1_valid            (s1_valid),
      .s1_event            (s1_event)
  );

  // The register file decodes the region, so only the offset bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         19:0] reg_addr_unused = reg_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // RECORD READ AND FORWARDING
  wire [SESSION_W-1:0] s1_session = s1_event[EVB_SESSION+:SESSION_W];
  wire [    REC_W-1:0] rec_rd_data;
  wire [    REC_W-1:0] next_rec;
  reg  [ SESSIONS-1:0] written_reg;
  reg                  p_valid_reg;
  reg  [    EVB_W-1:0] p_event_reg;
  reg  [    REC_W-1:0] p_rec_reg;

  mst_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(SESSIONS)
  ) u_record_ram (
      .clk    (clk),
      .wr_en  (c_valid_reg),
      .wr_addr(c_session),
      .wr_data(next_rec),
      .rd_en  (issue),
      .rd_addr(pick_session),
      .rd_data(rec_rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      p_valid_reg <= 1'b0;
    end else begin
      p_valid_reg <= s1_valid;
    end
    p_event_reg <= s1_event;
    if (c_valid_reg && c_session == s1_session) begin
      p_rec_reg <= next_rec;
    end else if (written_reg[s1_session]) begin
      p_rec_reg <= rec_rd_data;
    end else begin
      p_rec_reg <= {REC_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      written_reg <= {SESSIONS{1'b0}};
    end else if (c_valid_reg) begin
      written_reg[c_session] <= 1'b1;
    end
  end

  assign eng_stb_session = s1_session;

  // COMPARE STAGE
  wire [SESSION_W-1:0] p_session = p_event_reg[EVB_SESSION+:SESSION_W];
  assign eng_sqa_session = p_session;

  reg [31:0] iss_hash_mem[0:SESSIONS-1];
  // A command carries its own F. A SYN in LISTEN takes the F of the passive open, written
  // at least one cycle before the SYN reaches this stage because events issue two cycles apart.
  wire [   31:0] p_iss_hash = (p_event_reg[EVB_TYPE+:2] == EV_CMD) ?
      p_event_reg[EVB_ACK+:32] : iss_hash_mem[p_session];
  reg [REC_W-1:0] c_rec_reg;
  wire [31:0] rto_stored;
  wire [23:0] cfg_quota;
  wire [3:0] cfg_wscale;
  wire cfg_ts_offer;
  wire [31:0] now;
  wire f_seq_eq, f_seq_after, f_seq_in_wnd, f_last_in_wnd, f_trim_all, f_back_le_len;
  wire f_keep_full, f_paws_fail, f_seq_le_last_ack;
  wire f_ack_gt_una, f_ack_eq_una, f_ack_lt_una, f_ack_le_nxt, f_ack_gt_iss, f_ack_too_old;
  wire f_ack_covers_fin, f_ack_covers_rtt, f_all_acked, f_flight_zero, f_una_at_fin;
  wire f_wl1_lt, f_wl1_eq, f_wl2_le, f_wnd_same, f_wnd_above_max, f_ca_step, f_below_ssthresh;
  wire f_txe_ack_cur, f_rto_due, f_delack_due, f_idle_due, f_credit_update, f_tx_edge_later;
  wire [        10:0] trim;
  wire [        10:0] keep;
  wire [        31:0] rcv_nxt_data;
  wire [        31:0] rcv_nxt_fin;
  wire [        31:0] seq_plus_one;
  wire [        31:0] seq_end;
  wire [        31:0] wnd_scaled;
  wire [        31:0] ssthresh_loss;
  wire [        31:0] cwnd_fast;
  wire [        31:0] cwnd_plus_mss;
  wire [        31:0] cwnd_slow_start;
  wire [        31:0] acked_sum;
  wire [        15:0] syn_mss;
  wire [        31:0] syn_cwnd;
  wire [        15:0] smss;
  wire [        31:0] tx_end;
  wire [        31:0] tx_edge;
  wire [        23:0] sws_threshold;
  wire [        10:0] syn_keep;
  wire                f_syn_keep_full;
  wire [        31:0] syn_rcv_nxt;
  wire [        31:0] syn_rcv_nxt_fin;
  wire [        31:0] syn_radv;
  wire [        31:0] rto_dl_zero;
  wire [        31:0] rto_dl_cur;
  wire [        31:0] rto_dl_next;
  wire [        31:0] delack_dl;
  wire [        31:0] idle_dl_keep;
  wire [        31:0] idle_dl_wait;
  wire [        23:0] credit_avail;
  wire [        31:0] iss_choice;
  wire [SAMPLE_W-1:0] sample;

  mst_tcp_compare #(
      .RECORD_W(REC_W),
      .SAMPLE_W(SAMPLE_W)
  ) u_compare (
      .clk               (clk),
      .p_rec             (p_rec_reg),
      .ev_type           (p_event_reg[EVB_TYPE+:2]),
      .ev_seq            (p_event_reg[EVB_SEQ+:32]),
      .ev_ack            (p_event_reg[EVB_ACK+:32]),
      .ev_flags          (p_event_reg[EVB_FLAGS+:8]),
      .ev_wnd            (p_event_reg[EVB_WND+:16]),
      .ev_len            (p_event_reg[EVB_LEN+:11]),
      .ev_mss_valid      (p_event_reg[EVB_MSS_V]),
      .ev_mss            (p_event_reg[EVB_MSS+:16]),
      .ev_ts_valid       (p_event_reg[EVB_TS_V]),
      .ev_tsval          (p_event_reg[EVB_TSVAL+:32]),
      .ev_good           (p_event_reg[EVB_GOOD]),
      .sqa_snd_nxt       (sqa_snd_nxt),
      .stb_eng_quota     (stb_eng_quota),
      .stb_eng_mss       (stb_eng_mss),
      .stb_eng_wscale    (stb_eng_wscale),
      .stb_eng_ts_offer  (stb_eng_ts_offer),
      .rto_stored        (rto_stored),
      .cfg_rto_init      (rto_init_reg),
      .cfg_rto_max       (rto_max_reg),
      .cfg_delack_ticks  (delack_ticks_reg),
      .cfg_keepalive_idle(keepalive_idle_reg),
      .cfg_two_msl       (two_msl_reg),
      .tmr_now           (tmr_now),
      .ts_clock          (ts_clock),
      .iss_hash          (p_iss_hash),
      .iss_clock         (iss_clock),
      .cfg_quota         (cfg_quota),
      .cfg_wscale        (cfg_wscale),
      .cfg_ts_offer      (cfg_ts_offer),
      .now               (now),
      .f_seq_eq          (f_seq_eq),
      .f_seq_after       (f_seq_after),
      .f_seq_in_wnd      (f_seq_in_wnd),
      .f_last_in_wnd     (f_last_in_wnd),
      .f_trim_all        (f_trim_all),
      .f_back_le_len     (f_back_le_len),
      .f_keep_full       (f_keep_full),
      .trim              (trim),
      .keep              (keep),
      .rcv_nxt_data      (rcv_nxt_data),
      .rcv_nxt_fin       (rcv_nxt_fin),
      .seq_plus_one      (seq_plus_one),
      .seq_end           (seq_end),
      .f_paws_fail       (f_paws_fail),
      .f_seq_le_last_ack (f_seq_le_last_ack),
      .f_ack_gt_una      (f_ack_gt_una),
      .f_ack_eq_una      (f_ack_eq_una),
      .f_ack_lt_una      (f_ack_lt_una),
      .f_ack_le_nxt      (f_ack_le_nxt),
      .f_ack_gt_iss      (f_ack_gt_iss),
      .f_ack_too_old     (f_ack_too_old),
      .f_ack_covers_fin  (f_ack_covers_fin),
      .f_ack_covers_rtt  (f_ack_covers_rtt),
      .f_all_acked       (f_all_acked),
      .f_flight_zero     (f_flight_zero),
      .f_una_at_fin      (f_una_at_fin),
      .f_wl1_lt          (f_wl1_lt),
      .f_wl1_eq          (f_wl1_eq),
      .f_wl2_le          (f_wl2_le),
      .wnd_scaled        (wnd_scaled),
      .f_wnd_same        (f_wnd_same),
      .f_wnd_above_max   (f_wnd_above_max),
      .ssthresh_loss     (ssthresh_loss),
      .cwnd_fast         (cwnd_fast),
      .cwnd_plus_mss     (cwnd_plus_mss),
      .cwnd_slow_start   (cwnd_slow_start),
      .acked_sum         (acked_sum),
      .f_ca_step         (f_ca_step),
      .f_below_ssthresh  (f_below_ssthresh),
      .syn_mss           (syn_mss),
      .syn_cwnd          (syn_cwnd),
      .smss              (smss),
      .f_txe_ack_cur     (f_txe_ack_cur),
      .tx_end            (tx_end),
      .tx_edge           (tx_edge),
      .f_tx_edge_later   (f_tx_edge_later),
      .f_rto_due         (f_rto_due),
      .f_delack_due      (f_delack_due),
      .f_idle_due        (f_idle_due),
      .rto_dl_zero       (rto_dl_zero),
      .rto_dl_cur        (rto_dl_cur),
      .rto_dl_next       (rto_dl_next),
      .delack_dl         (delack_dl),
      .idle_dl_keep      (idle_dl_keep),
      .idle_dl_wait      (idle_dl_wait),
      .credit_avail      (credit_avail),
      .f_credit_update   (f_credit_update),
      .sws_threshold     (sws_threshold),
      .syn_keep          (syn_keep),
      .f_syn_keep_full   (f_syn_keep_full),
      .syn_rcv_nxt       (syn_rcv_nxt),
      .syn_rcv_nxt_fin   (syn_rcv_nxt_fin),
      .syn_radv          (syn_radv),
      .iss_choice        (iss_choice),
      .sample            (sample)
  );

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= p_valid_reg;
    end
    c_event_reg <= p_event_reg;
    c_rec_reg   <= p_rec_reg;
  end

  // UPDATE
  wire [ 7:0] ctrl_set;
  wire [ 7:0] ctrl_clr;
  wire        retx_set;
  wire        retx_clr;
  wire        init_valid;
  wire        bump_valid;
  wire        rxc_commit;
  wire [10:0] rxc_trim;
  wire [10:0] rxc_len;
  wire [31:0] rxc_seq;
  wire        reset_stb;
  wire        sample_valid;
  wire        cmd_err;
  wire        state_changed;
  wire        cack_request;
  wire        closed_reply;
  wire        cack_allow;
  wire [15:0] wnd_cur_field;
  wire [ 1:0] c_type = c_event_reg[EVB_TYPE+:2];
  wire        f_txe_wnd_cover = c_event_reg[EVB_WND+:16] >= wnd_cur_field;

  // CHALLENGE ACK LIMIT
  wire        cack_valid = c_valid_reg && cack_request;

  mst_rate_limit #(
      .LIMIT_W   (16),
      .INTERVAL_W(32)
  ) u_cack_limit (
      .clk         (clk),
      .rst         (rst),
      .tick        (tmr_tick),
      .cfg_limit   (cack_limit_reg),
      .cfg_interval(cack_interval_reg),
      .allow       (cack_allow),
      .request     (cack_valid)
  );

  always @(posedge clk) begin
    if (rst) begin
      eng_cnt_cack_sent    <= 32'd0;
      eng_cnt_cack_dropped <= 32'd0;
    end else if (cack_valid) begin
      if (cack_allow) begin
        eng_cnt_cack_sent <= eng_cnt_cack_sent + 32'd1;
      end else begin
        eng_cnt_cack_dropped <= eng_cnt_cack_dropped + 32'd1;
      end
    end
  end

  // F OF PASSIVE SESSIONS
  // Kept from the passive open, so a return to LISTEN keeps F and takes a new M. The array
  // holds no control state, because only a session in LISTEN reads it.
  wire listen_opened = c_valid_reg && (c_type == EV_CMD) &&
      (c_event_reg[EVB_KIND+:3] == MST_CMD_LISTEN) && !cmd_err;

  always @(posedge clk) begin
    if (listen_opened) begin
      iss_hash_mem[c_session] <= c_event_reg[EVB_ACK+:32];
    end
  end

  mst_tcp_update #(
      .RECORD_W(REC_W)
  ) u_update (
      .cur_rec          (c_rec_reg),
      .ev_type          (c_type),
      .ev_seq           (c_event_reg[EVB_SEQ+:32]),
      .ev_ack           (c_event_reg[EVB_ACK+:32]),
      .ev_flags         (c_event_reg[EVB_FLAGS+:8]),
      .ev_len           (c_event_reg[EVB_LEN+:11]),
      .ev_kind          (c_event_reg[EVB_KIND+:3]),
      .ev_ctrl          (c_event_reg[EVB_CTRL+:3]),
      .ev_good          (c_event_reg[EVB_GOOD]),
      .ev_ws_valid      (c_event_reg[EVB_WS_V]),
      .ev_ws            (c_event_reg[EVB_WS+:4]),
      .ev_ts_valid      (c_event_reg[EVB_TS_V]),
      .ev_tsval         (c_event_reg[EVB_TSVAL+:32]),
      .cfg_quota        (cfg_quota),
      .cfg_wscale       (cfg_wscale),
      .cfg_ts_offer     (cfg_ts_offer),
      .cfg_syn_retries  (syn_retries_reg),
      .cfg_keepalive_on (keepalive_on_reg),
      .now              (now),
      .cack_allow       (cack_allow),
      .f_seq_eq         (f_seq_eq),
      .f_seq_after      (f_seq_after),
      .f_seq_in_wnd     (f_seq_in_wnd),
      .f_last_in_wnd    (f_last_in_wnd),
      .f_trim_all       (f_trim_all),
      .f_back_le_len    (f_back_le_len),
      .f_keep_full      (f_keep_full),
      .trim             (trim),
      .keep             (keep),
      .rcv_nxt_data     (rcv_nxt_data),
      .rcv_nxt_fin      (rcv_nxt_fin),
      .seq_plus_one     (seq_plus_one),
      .seq_end          (seq_end),
      .f_paws_fail      (f_paws_fail),
      .f_seq_le_last_ack(f_seq_le_last_ack),
      .f_ack_gt_una     (f_ack_gt_una),
      .f_ack_eq_una     (f_ack_eq_una),
      .f_ack_lt_una     (f_ack_lt_una),
      .f_ack_le_nxt     (f_ack_le_nxt),
      .f_ack_gt_iss     (f_ack_gt_iss),
      .f_ack_too_old    (f_ack_too_old),
      .f_ack_covers_fin (f_ack_covers_fin),
      .f_ack_covers_rtt (f_ack_covers_rtt),
      .f_all_acked      (f_all_acked),
      .f_flight_zero    (f_flight_zero),
      .f_una_at_fin     (f_una_at_fin),
      .f_wl1_lt         (f_wl1_lt),
      .f_wl1_eq         (f_wl1_eq),
      .f_wl2_le         (f_wl2_le),
      .wnd_scaled       (wnd_scaled),
      .f_wnd_same       (f_wnd_same),
      .f_wnd_above_max  (f_wnd_above_max),
      .ssthresh_loss    (ssthresh_loss),
      .cwnd_fast        (cwnd_fast),
      .cwnd_plus_mss    (cwnd_plus_mss),
      .cwnd_slow_start  (cwnd_slow_start),
      .acked_sum        (acked_sum),
      .f_ca_step        (f_ca_step),
      .f_below_ssthresh (f_below_ssthresh),
      .syn_mss          (syn_mss),
      .syn_cwnd         (syn_cwnd),
      .smss             (smss),
      .f_txe_ack_cur    (f_txe_ack_cur),
      .f_txe_wnd_cover  (f_txe_wnd_cover),
      .tx_end           (tx_end),
      .tx_edge          (tx_edge),
      .f_tx_edge_later  (f_tx_edge_later),
      .f_rto_due        (f_rto_due),
      .f_delack_due     (f_delack_due),
      .f_idle_due       (f_idle_due),
      .rto_dl_zero      (rto_dl_zero),
      .rto_dl_cur       (rto_dl_cur),
      .rto_dl_next      (rto_dl_next),
      .delack_dl        (delack_dl),
      .idle_dl_keep     (idle_dl_keep),
      .idle_dl_wait     (idle_dl_wait),
      .credit_avail     (credit_avail),
      .f_credit_update  (f_credit_update),
      .iss_choice       (iss_choice),
      .syn_keep         (syn_keep),
      .f_syn_keep_full  (f_syn_keep_full),
      .syn_rcv_nxt      (syn_rcv_nxt),
      .syn_rcv_nxt_fin  (syn_rcv_nxt_fin),
      .syn_radv         (syn_radv),
      .next_rec         (next_rec),
      .ctrl_set         (ctrl_set),
      .ctrl_clr         (ctrl_clr),
      .retx_set         (retx_set),
      .retx_clr         (retx_clr),
      .init_valid       (init_valid),
      .bump_valid       (bump_valid),
      .rxc_commit       (rxc_commit),
      .rxc_trim         (rxc_trim),
      .rxc_len          (rxc_len),
      .rxc_seq          (rxc_seq),
      .reset_stb        (reset_stb),
      .sample_valid     (sample_valid),
      .cmd_err          (cmd_err),
      .cack_request     (cack_request),
      .closed_reply     (closed_reply),
      .state_changed    (state_changed)
  );

  // WRITE-BACK FIELDS
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] n_state = next_rec[REC_STATE+:4];
  wire [31:0] n_radv = next_rec[REC_RADV+:32];
  wire [31:0] c_radv = c_rec_reg[REC_RADV+:32];
  wire [3:0] c_state = c_rec_reg[REC_STATE+:4];
  /* verilator lint_on UNUSEDSIGNAL */
  // An update that stops the persist timer is sent on even when the window keeps its value, so
  // that order control and the scheduler report a head that is still short of it again.
  wire persist_stopped = c_rec_reg[REC_PERSIST] && !next_rec[REC_PERSIST];
  wire        window_changed = (next_rec[REC_SND_UNA+:32] != c_rec_reg[REC_SND_UNA+:32]) ||
      (next_rec[REC_SND_WND+:32] != c_rec_reg[REC_SND_WND+:32]) ||
      (next_rec[REC_CWND+:32] != c_rec_reg[REC_CWND+:32]) || persist_stopped;

  // READ-PORT MIRRORS
  wire status_rtt_first;

  mst_tcp_mirror #(
      .SESSIONS(SESSIONS),
      .RECORD_W(REC_W)
  ) u_mirror (
      .clk               (clk),
      .rst               (rst),
      .c_valid           (c_valid_reg),
      .c_session         (c_session),
      .next_rec          (next_rec),
      .sws_threshold     (sws_threshold),
      .written           (written_reg),
      .p_session         (p_session),
      .wnd_cur_field     (wnd_cur_field),
      .eng_ts_on_vec     (eng_ts_on_vec),
      .bld_eng_session   (bld_eng_session),
      .eng_rcv_nxt       (eng_rcv_nxt),
      .eng_rcv_wnd       (eng_rcv_wnd),
      .eng_ts_recent     (eng_ts_recent),
      .eng_ts_on         (eng_ts_on),
      .eng_snd_una       (eng_snd_una),
      .eng_state         (eng_state),
      .eng_iss           (eng_iss),
      .eng_mss           (eng_mss),
      .eng_fin_sent      (eng_fin_sent),
      .eng_snd_wscale_ok (eng_snd_wscale_ok),
      .eng_rst_reply     (eng_rst_reply),
      .eng_rst_ack_form  (eng_rst_ack_form),
      .eng_rst_seq       (eng_rst_seq),
      .eng_mss_wr_valid  (eng_mss_wr_valid),
      .eng_mss_wr_session(eng_mss_wr_session),
      .eng_mss_wr_mss    (eng_mss_wr_mss),
      .eng_mss_wr_ts     (eng_mss_wr_ts),
      .eng_mss_wr_open   (eng_mss_wr_open),
      .stb_status_session(stb_status_session),
      .eng_st_state      (eng_st_state),
      .eng_st_snd_una    (eng_st_snd_una),
      .eng_st_rcv_nxt    (eng_st_rcv_nxt),
      .eng_st_snd_wnd    (eng_st_snd_wnd),
      .eng_st_cwnd       (eng_st_cwnd),
      .status_rtt_first  (status_rtt_first),
      .tmr_scan_valid    (tmr_scan_valid),
      .tmr_scan_session  (tmr_scan_session),
      .eng_scan_rto_on   (eng_scan_rto_on),
      .eng_scan_rto_dl   (eng_scan_rto_dl),
      .eng_scan_delack_on(eng_scan_delack_on),
      .eng_scan_delack_dl(eng_scan_delack_dl),
      .eng_scan_idle_on  (eng_scan_idle_on),
      .eng_scan_idle_dl  (eng_scan_idle_dl)
  );

  // RTT ESTIMATES
  mst_tcp_rtt #(
      .SESSIONS(SESSIONS),
      .SAMPLE_W(SAMPLE_W)
  ) u_rtt (
      .clk               (clk),
      .rst               (rst),
      .cfg_rto_init      (rto_init_reg),
      .cfg_rto_min       (rto_min_reg),
      .cfg_rto_max       (rto_max_reg),
      .c_valid           (c_valid_reg),
      .c_session         (c_session),
      .c_rtt_first       (c_rec_reg[REC_RTT_FIRST]),
      .sample_valid      (sample_valid),
      .sample            (sample),
      .p_session         (p_session),
      .rto_stored        (rto_stored),
      .stb_status_session(stb_status_session),
      .status_rtt_first  (status_rtt_first),
      .eng_st_srtt       (eng_st_srtt),
      .eng_st_rto        (eng_st_rto)
  );

  // REQUESTS AND EVENT OUTPUTS
  mst_tcp_results #(
      .SESSIONS(SESSIONS),
      .HANDLE_W(HANDLE_W),
      .RECORD_W(REC_W)
  ) u_results (
      .clk                 (clk),
      .rst                 (rst),
      .c_valid             (c_valid_reg),
      .c_session           (c_session),
      .c_type              (c_type),
      .c_handle            (c_event_reg[EVB_HANDLE+:HANDLE_W]),
      .c_seq               (c_event_reg[EVB_SEQ+:32]),
      .c_ack               (c_event_reg[EVB_ACK+:32]),
      .c_flags             (c_event_reg[EVB_FLAGS+:8]),
      .c_len               (c_event_reg[EVB_LEN+:11]),
      .next_rec            (next_rec),
      .window_changed      (window_changed),
      .ctrl_set            (ctrl_set),
      .ctrl_clr            (ctrl_clr),
      .retx_set            (retx_set),
      .retx_clr            (retx_clr),
      .init_valid          (init_valid),
      .bump_valid          (bump_valid),
      .rxc_commit          (rxc_commit),
      .rxc_trim            (rxc_trim),
      .rxc_len             (rxc_len),
      .rxc_seq             (rxc_seq),
      .reset_stb           (reset_stb),
      .cmd_err             (cmd_err),
      .closed_reply        (closed_reply),
      .state_changed       (state_changed),
      .imm_ack             (imm_ack),
      .imm_err             (imm_err),
      .imm_rdata           (imm_rdata),
      .eng_rxc_valid       (eng_rxc_valid),
      .eng_rxc_handle      (eng_rxc_handle),
      .eng_rxc_commit      (eng_rxc_commit),
      .eng_rxc_trim_front  (eng_rxc_trim_front),
      .eng_rxc_len         (eng_rxc_len),
      .eng_rxc_seq         (eng_rxc_seq),
      .command_reg_ack     (command_reg_ack),
      .command_reg_rdata   (command_reg_rdata),
      .command_reg_err     (command_reg_err),
      .eng_una_valid       (eng_una_valid),
      .eng_una_session     (eng_una_session),
      .eng_una             (eng_una),
      .eng_wnd             (eng_wnd),
      .eng_snd_init_valid  (eng_snd_init_valid),
      .eng_snd_init        (eng_snd_init),
      .eng_snd_bump_valid  (eng_snd_bump_valid),
      .eng_snd_bump_session(eng_snd_bump_session),
      .eng_ctrl_req        (eng_ctrl_req),
      .eng_retx_req        (eng_retx_req),
      .eng_sendable        (eng_sendable),
      .eng_data_ok         (eng_data_ok),
      .eng_closed          (eng_closed),
      .eng_reset_stb       (eng_reset_stb),
      .eng_reset_session   (eng_reset_session),
      .ord_busy            (ord_busy),
      .rtb_host_pending    (rtb_host_pending),
      .eng_evt_valid       (eng_evt_valid),
      .eng_evt_session     (eng_evt_session),
      .eng_evt_state       (eng_evt_state),
      .reply_read          (reply_read),
      .reply_session       (reply_session),
      .stb_tuple_peer_ip   (stb_tuple_peer_ip),
      .stb_tuple_peer_port (stb_tuple_peer_port),
      .stb_tuple_local_port(stb_tuple_local_port),
      .eng_rsp_valid       (eng_rsp_valid),
      .eng_rsp_session     (eng_rsp_session),
      .eng_rsp_peer_ip     (eng_rsp_peer_ip),
      .eng_rsp_peer_port   (eng_rsp_peer_port),
      .eng_rsp_local_port  (eng_rsp_local_port),
      .eng_rsp_seq         (eng_rsp_seq),
      .eng_rsp_ack         (eng_rsp_ack),
      .eng_rsp_flags       (eng_rsp_flags),
      .eng_rsp_len         (eng_rsp_len)
  );

endmodule
