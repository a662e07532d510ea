// Compare stage of the session engine: sequence compares and candidate values, registered.
module mst_tcp_compare #(
    parameter integer RECORD_W = 684,
    parameter integer SAMPLE_W = 28
) (
    input wire clk,

    // RECORD AND EVENT
    input wire [RECORD_W-1:0] p_rec,
    input wire [         1:0] ev_type,
    input wire [        31:0] ev_seq,
    input wire [        31:0] ev_ack,
    input wire [         7:0] ev_flags,
    input wire [        15:0] ev_wnd,
    input wire [        10:0] ev_len,
    input wire                ev_mss_valid,
    input wire [        15:0] ev_mss,
    input wire                ev_ts_valid,
    input wire [        31:0] ev_tsval,
    input wire                ev_good,

    // SIDE INPUTS
    input wire [31:0] sqa_snd_nxt,
    input wire [23:0] stb_eng_quota,
    input wire [15:0] stb_eng_mss,
    input wire [ 3:0] stb_eng_wscale,
    input wire        stb_eng_ts_offer,
    input wire [31:0] rto_stored,
    input wire [31:0] cfg_rto_init,
    input wire [31:0] cfg_rto_max,
    input wire [31:0] cfg_delack_ticks,
    input wire [31:0] cfg_keepalive_idle,
    input wire [31:0] cfg_two_msl,         // twice the MSL
    input wire [31:0] tmr_now,
    input wire [31:0] ts_clock,
    input wire [31:0] iss_hash,            // F of RFC 6528
    input wire [31:0] iss_clock,           // M of RFC 6528

    // REGISTERED RESULTS
    output reg [23:0] cfg_quota,
    output reg [3:0] cfg_wscale,
    output reg cfg_ts_offer,
    output reg [31:0] now,
    output reg f_seq_eq,
    output reg f_seq_after,
    output reg f_seq_in_wnd,
    output reg f_last_in_wnd,
    output reg f_trim_all,
    output reg f_back_le_len,
    output reg f_keep_full,
    output reg [10:0] trim,
    output reg [10:0] keep,
    output reg [31:0] rcv_nxt_data,
    output reg [31:0] rcv_nxt_fin,
    output reg [31:0] seq_plus_one,
    output reg [31:0] seq_end,
    output reg f_paws_fail,
    output reg f_seq_le_last_ack,
    output reg f_ack_gt_una,
    output reg f_ack_eq_una,
    output reg f_ack_lt_una,
    output reg f_ack_le_nxt,
    output reg f_ack_gt_iss,
    output reg f_ack_too_old,
    output reg f_ack_covers_fin,
    output reg f_ack_covers_rtt,
    output reg f_all_acked,
    output reg f_flight_zero,
    output reg f_una_at_fin,
    output reg f_wl1_lt,
    output reg f_wl1_eq,
    output reg f_wl2_le,
    output reg [31:0] wnd_scaled,
    output reg f_wnd_same,
    output reg f_wnd_above_max,
    output reg [31:0] ssthresh_loss,
    output reg [31:0] cwnd_fast,
    output reg [31:0] cwnd_plus_mss,
    output reg [31:0] cwnd_slow_start,
    output reg [31:0] acked_sum,
    output reg f_ca_step,
    output reg f_below_ssthresh,
    output reg [15:0] syn_mss,
    output reg [31:0] syn_cwnd,
    output reg [15:0] smss,
    output reg f_txe_ack_cur,
    output reg [31:0] tx_end,
    output reg [31:0] tx_edge,
    output reg f_tx_edge_later,
    output reg f_rto_due,
    output reg f_delack_due,
    output reg f_idle_due,
    output reg [31:0] rto_dl_zero,
    output reg [31:0] rto_dl_cur,
    output reg [31:0] rto_dl_next,
    output reg [31:0] delack_dl,
    output reg [31:0] idle_dl_keep,
    output reg [31:0] idle_dl_wait,
    output reg [23:0] credit_avail,
    output reg f_credit_update,
    output reg [23:0] sws_threshold,
    output reg [10:0] syn_keep,
    output reg f_syn_keep_full,
    output reg [31:0] syn_rcv_nxt,
    output reg [31:0] syn_rcv_nxt_fin,
    output reg [31:0] syn_radv,
    output reg [31:0] iss_choice,
    output reg [SAMPLE_W-1:0] sample
);

  `include "mst_defs.vh"
  `include "../tcp/mst_tcp_record.vh"

  localparam [31:0] SAMPLE_MAX = (32'd1 << SAMPLE_W) - 32'd1;
  localparam [15:0] DEFAULT_MSS = 16'd536;
  localparam [15:0] MTU_MSS = 16'd1460;  // 1,500-byte IPv4 MTU less the IPv4 and TCP headers
  localparam [15:0] TS_OPTION_LEN = 16'd12;
  localparam [15:0] IW4_LIMIT = 16'd1095;

  // Effective send MSS of a session MSS, the SMSS of RFC 5681
  function [15:0] send_mss;
    input [15:0] mss;
    input ts_on;
    begin
      if (!ts_on) begin
        send_mss = (mss > MTU_MSS) ? MTU_MSS : mss;
      end else if (mss > MTU_MSS) begin
        send_mss = MTU_MSS - TS_OPTION_LEN;
      end else if (mss > TS_OPTION_LEN) begin
        send_mss = mss - TS_OPTION_LEN;
      end else begin
        send_mss = 16'd0;
      end
    end
  endfunction

  // RECORD FIELDS
  wire [3:0] r_state = p_rec[REC_STATE+:4];
  wire r_ts_on = p_rec[REC_TS_ON];
  wire r_ws_ok = p_rec[REC_WS_OK];
  wire r_rtt_first = p_rec[REC_RTT_FIRST];
  wire r_rto_on = p_rec[REC_RTO_ON];
  wire r_delack_on = p_rec[REC_DELACK_ON];
  wire r_idle_on = p_rec[REC_IDLE_ON];
  wire [3:0] r_snd_ws = p_rec[REC_SND_WS+:4];
  wire [3:0] r_rcv_ws = p_rec[REC_RCV_WS+:4];
  wire [3:0] r_backoff = p_rec[REC_BACKOFF+:4];
  wire [15:0] r_mss = p_rec[REC_PEER_MSS+:16];
  wire [23:0] r_rx_avail = p_rec[REC_RX_AVAIL+:24];
  wire [31:0] r_iss = p_rec[REC_ISS+:32];
  wire [31:0] r_rcv_nxt = p_rec[REC_RCV_NXT+:32];
  wire [31:0] r_last_ack = p_rec[REC_LAST_ACK+:32];
  wire [31:0] r_snd_una = p_rec[REC_SND_UNA+:32];
  wire [31:0] r_snd_wnd = p_rec[REC_SND_WND+:32];
  wire [31:0] r_wl1 = p_rec[REC_WL1+:32];
  wire [31:0] r_wl2 = p_rec[REC_WL2+:32];
  wire [31:0] r_ts_recent = p_rec[REC_TS_RECENT+:32];
  wire [31:0] r_cwnd = p_rec[REC_CWND+:32];
  wire [31:0] r_ssthresh = p_rec[REC_SSTHRESH+:32];
  wire [31:0] r_acked_bytes = p_rec[REC_ACKED_BYTES+:32];
  wire [31:0] r_rtt_seq = p_rec[REC_RTT_SEQ+:32];
  wire [31:0] r_rtt_start = p_rec[REC_RTT_START+:32];
  wire [31:0] r_fin_seq = p_rec[REC_FIN_SEQ+:32];
  wire [31:0] r_rto_dl = p_rec[REC_RTO_DL+:32];
  wire [31:0] r_delack_dl = p_rec[REC_DELACK_DL+:32];
  wire [31:0] r_idle_dl = p_rec[REC_IDLE_DL+:32];
  wire [31:0] r_max_snd_wnd = p_rec[REC_MAX_SND_WND+:32];
  wire [31:0] r_radv = p_rec[REC_RADV+:32];

  // RECEIVE COMPARES
  wire [11:0] seg_total = {1'b0, ev_len} + {11'd0, ev_flags[MST_TCP_SYN]} +
      {11'd0, ev_flags[MST_TCP_FIN]};
  wire [31:0] rx_wnd = {8'd0, r_rx_avail};
  wire [31:0] seq_ahead = ev_seq - r_rcv_nxt;
  wire [31:0] last_ahead = seq_ahead + {20'd0, seg_total} - 32'd1;
  wire [31:0] seq_behind = r_rcv_nxt - ev_seq;
  wire [10:0] trim_next = seq_behind[10:0];
  wire [10:0] rem_len = ev_len - trim_next;
  wire [10:0] keep_next = ({13'd0, rem_len} > r_rx_avail) ? r_rx_avail[10:0] : rem_len;
  // Several differences are used only for their sign, as modulo 2^32 compares.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] paws_diff = ev_tsval - r_ts_recent;
  wire [31:0] last_ack_diff = ev_seq - r_last_ack;

  // ACKNOWLEDGEMENT COMPARES
  wire [31:0] ack_una = ev_ack - r_snd_una;
  wire [31:0] ack_nxt = ev_ack - sqa_snd_nxt;
  wire [31:0] ack_iss = ev_ack - r_iss;
  wire [31:0] ack_fin = ev_ack - r_fin_seq;
  wire [31:0] ack_rtt = ev_ack - r_rtt_seq;
  wire [31:0] wl1_diff = ev_seq - r_wl1;
  wire [31:0] wl2_diff = ev_ack - r_wl2;
  wire [31:0] ack_floor = ev_ack + r_max_snd_wnd - r_snd_una;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] flight = sqa_snd_nxt - r_snd_una;
  wire [31:0] wnd_scaled_next = {16'd0, ev_wnd} << r_snd_ws;

  // CONGESTION CONTROL
  wire [15:0] smss_next = send_mss(r_mss, r_ts_on);
  wire [31:0] mss_wide = {16'd0, smss_next};
  wire [31:0] mss_double = mss_wide << 1;
  wire [31:0] flight_half = flight >> 1;
  wire [31:0] ssthresh_loss_next = (flight_half > mss_double) ? flight_half : mss_double;
  wire [31:0] cwnd_fast_next = ssthresh_loss_next + mss_double + mss_wide;
  wire [31:0] acked_step = (ack_una > mss_wide) ? mss_wide : ack_una;
  wire [31:0] acked_sum_next = r_acked_bytes + ack_una;

  // SYN: session MSS and initial window
  // Both candidates are limited before the compare picks one, which keeps the table's MSS input
  // off a serial chain. SMSS never exceeds 1,460, so the two-segment window never applies.
  wire [15:0] offer_mss = stb_eng_mss;
  wire [15:0] peer_mss = ev_mss_valid ? ev_mss : DEFAULT_MSS;
  wire syn_ts_on = ev_ts_valid && stb_eng_ts_offer;
  wire peer_lower = (peer_mss < offer_mss);
  wire [15:0] syn_mss_next = peer_lower ? peer_mss : offer_mss;
  wire [15:0] peer_smss = send_mss(peer_mss, syn_ts_on);
  wire [15:0] offer_smss = send_mss(offer_mss, syn_ts_on);
  wire [15:0] syn_smss = peer_lower ? peer_smss : offer_smss;
  wire [31:0] syn_smss_wide = {16'd0, syn_smss};
  wire [31:0] syn_cwnd_next = (syn_smss <= IW4_LIMIT) ? (syn_smss_wide << 2) :
      ((syn_smss_wide << 1) + syn_smss_wide);

  // DATA ON A SYN
  // The payload of a SYN-ACK starts at IRS + 1 and is cut to the space left.
  wire [10:0] syn_keep_next = ({13'd0, ev_len} > r_rx_avail) ? r_rx_avail[10:0] : ev_len;

  // RIGHT EDGE SHOWN BY A SENT FRAME
  // Frames of the SYN states carry their window unscaled. A pure SYN has an ACK field of 0, so
  // its edge is an offset until the SYN of the peer gives RCV.NXT.
  wire syn_state = (r_state == MST_STATE_SYN_SENT) || (r_state == MST_STATE_SYN_RCVD);
  wire [3:0] tx_shift = (ev_flags[MST_TCP_SYN] || !r_ws_ok || syn_state) ? 4'd0 : r_rcv_ws;
  wire [31:0] tx_window = {16'd0, ev_wnd} << tx_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] tx_edge_ahead = ev_ack + tx_window - r_radv;
  /* verilator lint_on UNUSEDSIGNAL */

  // SILLY-WINDOW THRESHOLD AND CREDIT
  wire [23:0] quota_half = {1'b0, stb_eng_quota[23:1]};
  wire [23:0] threshold = (quota_half > {8'd0, offer_mss}) ? {8'd0, offer_mss} : quota_half;
  wire [31:0] space_ahead = r_rcv_nxt + {8'd0, r_rx_avail} - r_radv;
  wire [31:0] credit_ahead_sum = space_ahead + {8'd0, ev_seq[23:0]};
  wire [31:0] credit_ahead_full = r_rcv_nxt + {8'd0, stb_eng_quota} - r_radv;

  // TIMERS
  wire [31:0] rto_base_raw = r_rtt_first ? cfg_rto_init : rto_stored;
  wire [31:0] rto_base = (rto_base_raw > cfg_rto_max) ? cfg_rto_max : rto_base_raw;
  wire [3:0] backoff_up = (r_backoff == 4'hf) ? r_backoff : r_backoff + 4'd1;
  wire [47:0] rto_shift_cur = {16'd0, rto_base} << r_backoff;
  wire [47:0] rto_shift_next = {16'd0, rto_base} << backoff_up;
  wire [31:0] rto_cur = (rto_shift_cur > {16'd0, cfg_rto_max}) ? cfg_rto_max : rto_shift_cur[31:0];
  wire [31:0] rto_next = (rto_shift_next > {16'd0, cfg_rto_max}) ? cfg_rto_max :
      rto_shift_next[31:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] rto_late = tmr_now - r_rto_dl;
  wire [31:0] delack_late = tmr_now - r_delack_dl;
  wire [31:0] idle_late = ts_clock - r_idle_dl;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] rtt_elapsed = tmr_now - r_rtt_start;

  // COMMANDS
  wire [24:0] credit_sum = {1'b0, r_rx_avail} + ev_seq[24:0];
  wire credit_capped = credit_sum > {1'b0, stb_eng_quota};
  wire [23:0] credit_avail_next = credit_capped ? stb_eng_quota : credit_sum[23:0];
  wire [31:0] credit_ahead = credit_capped ? credit_ahead_full : credit_ahead_sum;
  wire space_at_threshold = !space_ahead[31] && (space_ahead >= {8'd0, threshold});
  wire credit_at_threshold = !credit_ahead[31] && (credit_ahead >= {8'd0, threshold});
  wire use_arg_iss = (ev_type == EV_CMD) && ev_good;

  // RESULTS
  always @(posedge clk) begin
    cfg_quota <= stb_eng_quota;
    cfg_wscale <= stb_eng_wscale;
    cfg_ts_offer <= stb_eng_ts_offer;
    now <= tmr_now;
    f_seq_eq <= (seq_ahead == 32'd0);
    f_seq_after <= !seq_ahead[31] && (seq_ahead != 32'd0);
    f_seq_in_wnd <= (seq_ahead < rx_wnd);
    f_last_in_wnd <= (last_ahead < rx_wnd);
    f_trim_all <= (seq_behind >= {21'd0, ev_len});
    f_back_le_len <= (seq_behind <= {21'd0, ev_len});
    f_keep_full <= (keep_next == rem_len);
    trim <= trim_next;
    keep <= keep_next;
    rcv_nxt_data <= r_rcv_nxt + {21'd0, keep_next};
    rcv_nxt_fin <= r_rcv_nxt + {21'd0, keep_next} + 32'd1;
    seq_plus_one <= ev_seq + 32'd1;
    seq_end <= ev_seq + {20'd0, seg_total};
    f_paws_fail <= r_ts_on && ev_ts_valid && paws_diff[31];
    f_seq_le_last_ack <= last_ack_diff[31] || (last_ack_diff == 32'd0);
    f_ack_gt_una <= !ack_una[31] && (ack_una != 32'd0);
    f_ack_eq_una <= (ack_una == 32'd0);
    f_ack_lt_una <= ack_una[31];
    f_ack_le_nxt <= ack_nxt[31] || (ack_nxt == 32'd0);
    f_ack_gt_iss <= !ack_iss[31] && (ack_iss != 32'd0);
    f_ack_too_old <= ack_floor[31];
    f_ack_covers_fin <= !ack_fin[31] && (ack_fin != 32'd0);
    f_ack_covers_rtt <= !ack_rtt[31];
    f_all_acked <= (ack_nxt == 32'd0);
    f_flight_zero <= (flight == 32'd0);
    f_una_at_fin <= (r_snd_una == r_fin_seq);
    f_wl1_lt <= !wl1_diff[31] && (wl1_diff != 32'd0);
    f_wl1_eq <= (wl1_diff == 32'd0);
    f_wl2_le <= !wl2_diff[31];
    wnd_scaled <= wnd_scaled_next;
    f_wnd_same <= (wnd_scaled_next == r_snd_wnd);
    f_wnd_above_max <= (wnd_scaled_next > r_max_snd_wnd);
    ssthresh_loss <= ssthresh_loss_next;
    cwnd_fast <= cwnd_fast_next;
    cwnd_plus_mss <= r_cwnd + mss_wide;
    cwnd_slow_start <= r_cwnd + acked_step;
    acked_sum <= acked_sum_next;
    f_ca_step <= (acked_sum_next >= r_cwnd);
    f_below_ssthresh <= (r_cwnd < r_ssthresh);
    syn_mss <= syn_mss_next;
    syn_cwnd <= syn_cwnd_next;
    smss <= smss_next;
    f_txe_ack_cur <= (ev_ack == r_rcv_nxt);
    tx_end <= ev_seq + {21'd0, ev_len};
    tx_edge <= ev_ack + tx_window;
    f_tx_edge_later <= !tx_edge_ahead[31] && (tx_edge_ahead != 32'd0);
    f_rto_due <= r_rto_on && !rto_late[31];
    f_delack_due <= r_delack_on && !delack_late[31];
    f_idle_due <= r_idle_on && !idle_late[31];
    rto_dl_zero <= tmr_now + rto_base;
    rto_dl_cur <= tmr_now + rto_cur;
    rto_dl_next <= tmr_now + rto_next;
    delack_dl <= tmr_now + cfg_delack_ticks;
    idle_dl_keep <= ts_clock + cfg_keepalive_idle;
    idle_dl_wait <= ts_clock + cfg_two_msl;
    credit_avail <= credit_avail_next;
    f_credit_update <= !space_at_threshold && credit_at_threshold;
    sws_threshold <= threshold;
    syn_keep <= syn_keep_next;
    f_syn_keep_full <= (syn_keep_next == ev_len);
    syn_rcv_nxt <= ev_seq + 32'd1 + {21'd0, syn_keep_next};
    syn_rcv_nxt_fin <= ev_seq + 32'd2 + {21'd0, syn_keep_next};
    syn_radv <= ev_seq + 32'd1 + r_radv;
    iss_choice <= use_arg_iss ? ev_seq : iss_hash + iss_clock;
    sample <= (rtt_elapsed > SAMPLE_MAX) ? SAMPLE_MAX[SAMPLE_W-1:0] : rtt_elapsed[SAMPLE_W-1:0];
  end

endmodule
