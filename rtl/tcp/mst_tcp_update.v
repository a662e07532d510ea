// Next connection record and actions for one event of the session engine.
module mst_tcp_update #(
    parameter integer RECORD_W = 684
) (
    input wire [RECORD_W-1:0] cur_rec,

    // EVENT
    input wire [ 1:0] ev_type,
    input wire [31:0] ev_seq,
    input wire [31:0] ev_ack,
    input wire [ 7:0] ev_flags,
    input wire [10:0] ev_len,
    input wire [ 2:0] ev_kind,
    input wire [ 2:0] ev_ctrl,
    input wire        ev_good,
    input wire        ev_ws_valid,
    input wire [ 3:0] ev_ws,
    input wire        ev_ts_valid,
    input wire [31:0] ev_tsval,

    // SESSION CONFIGURATION AND GLOBALS
    input wire [23:0] cfg_quota,
    input wire [ 3:0] cfg_wscale,        // 15 when not offered
    input wire        cfg_ts_offer,
    input wire [ 3:0] cfg_syn_retries,
    input wire        cfg_keepalive_on,
    input wire [31:0] now,
    input wire        cack_allow,        // a challenge ACK may be sent

    // RECEIVE COMPARES
    input wire        f_seq_eq,
    input wire        f_seq_after,
    input wire        f_seq_in_wnd,
    input wire        f_last_in_wnd,
    input wire        f_trim_all,
    input wire        f_back_le_len,
    input wire        f_keep_full,
    input wire [10:0] trim,
    input wire [10:0] keep,
    input wire [31:0] rcv_nxt_data,      // RCV.NXT + kept bytes
    input wire [31:0] rcv_nxt_fin,       // the same plus the FIN
    input wire [31:0] seq_plus_one,
    input wire [31:0] seq_end,           // SEG.SEQ + SEG.LEN
    input wire        f_paws_fail,
    input wire        f_seq_le_last_ack,

    // ACKNOWLEDGEMENT COMPARES
    input wire        f_ack_gt_una,
    input wire        f_ack_eq_una,
    input wire        f_ack_lt_una,
    input wire        f_ack_le_nxt,
    input wire        f_ack_gt_iss,
    input wire        f_ack_too_old,     // below SND.UNA - MAX.SND.WND
    input wire        f_ack_covers_fin,
    input wire        f_ack_covers_rtt,
    input wire        f_all_acked,
    input wire        f_flight_zero,
    input wire        f_una_at_fin,
    input wire        f_wl1_lt,
    input wire        f_wl1_eq,
    input wire        f_wl2_le,
    input wire [31:0] wnd_scaled,
    input wire        f_wnd_same,
    input wire        f_wnd_above_max,

    // CONGESTION CONTROL CANDIDATES
    input wire [31:0] ssthresh_loss,
    input wire [31:0] cwnd_fast,
    input wire [31:0] cwnd_plus_mss,
    input wire [31:0] cwnd_slow_start,
    input wire [31:0] acked_sum,
    input wire        f_ca_step,
    input wire        f_below_ssthresh,
    input wire [15:0] syn_mss,
    input wire [31:0] syn_cwnd,
    input wire [15:0] smss,              // effective send MSS

    // TRANSMIT COMPARES
    input wire        f_txe_ack_cur,
    input wire        f_txe_wnd_cover,  // frame window at least the current one
    input wire [31:0] tx_end,
    input wire [31:0] tx_edge,
    input wire        f_tx_edge_later,

    // TIMERS
    input wire        f_rto_due,
    input wire        f_delack_due,
    input wire        f_idle_due,
    input wire [31:0] rto_dl_zero,
    input wire [31:0] rto_dl_cur,
    input wire [31:0] rto_dl_next,
    input wire [31:0] delack_dl,
    input wire [31:0] idle_dl_keep,
    input wire [31:0] idle_dl_wait,

    // COMMANDS
    input wire [23:0] credit_avail,
    input wire        f_credit_update,
    input wire [31:0] iss_choice,

    // DATA ON A SYN
    input wire [10:0] syn_keep,
    input wire        f_syn_keep_full,
    input wire [31:0] syn_rcv_nxt,
    input wire [31:0] syn_rcv_nxt_fin,   // the same plus the FIN
    input wire [31:0] syn_radv,

    // RESULTS
    output reg  [RECORD_W-1:0] next_rec,
    output reg  [         7:0] ctrl_set,
    output reg  [         7:0] ctrl_clr,
    output reg                 retx_set,
    output reg                 retx_clr,
    output reg                 init_valid,
    output reg                 bump_valid,
    output reg                 rxc_commit,
    output reg  [        10:0] rxc_trim,
    output reg  [        10:0] rxc_len,
    output reg  [        31:0] rxc_seq,
    output reg                 reset_stb,
    output reg                 sample_valid,
    output reg                 cmd_err,
    output reg                 cack_request,
    output reg                 closed_reply,  // reset reply through the reply queue
    output wire                state_changed
);

  `include "mst_defs.vh"
  `include "../tcp/mst_tcp_record.vh"

  localparam [15:0] DEFAULT_MSS = 16'd536;
  localparam [3:0] WSCALE_OFF = 4'd15;
  localparam [3:0] WSCALE_MAX = 4'd14;
  localparam [3:0] BACKOFF_MAX = 4'd15;
  localparam [3:0] KEEPALIVE_PROBES = 4'd8;
  localparam [7:0] CTRL_ALL = 8'hff;

  // CURRENT FIELDS
  wire [3:0] state = cur_rec[REC_STATE+:4];
  wire passive = cur_rec[REC_PASSIVE];
  wire fin_sent = cur_rec[REC_FIN_SENT];
  wire ts_on = cur_rec[REC_TS_ON];
  wire rtt_timing = cur_rec[REC_RTT_TIMING];
  wire recovery = cur_rec[REC_RECOVERY];
  wire rto_on = cur_rec[REC_RTO_ON];
  wire persist = cur_rec[REC_PERSIST];
  wire delack_on = cur_rec[REC_DELACK_ON];
  wire [1:0] dupacks = cur_rec[REC_DUPACKS+:2];
  wire [3:0] backoff = cur_rec[REC_BACKOFF+:4];
  wire [3:0] retries = cur_rec[REC_RETRIES+:4];
  wire [23:0] rx_avail = cur_rec[REC_RX_AVAIL+:24];
  wire [31:0] ssthresh = cur_rec[REC_SSTHRESH+:32];
  wire [31:0] max_snd_wnd = cur_rec[REC_MAX_SND_WND+:32];
  wire [31:0] rcv_nxt = cur_rec[REC_RCV_NXT+:32];

  wire seg_syn = ev_flags[MST_TCP_SYN];
  wire seg_ack = ev_flags[MST_TCP_ACK];
  wire seg_rst = ev_flags[MST_TCP_RST];
  wire seg_fin = ev_flags[MST_TCP_FIN];
  wire seg_data = (ev_len != 11'd0);
  wire seg_empty = !seg_data && !seg_syn && !seg_fin;
  wire        in_window = seg_empty ? ((rx_avail == 24'd0) ? f_seq_eq : f_seq_in_wnd) :
                          ((rx_avail != 24'd0) && (f_seq_in_wnd || f_last_in_wnd));
  wire [3:0] backoff_up = (backoff == BACKOFF_MAX) ? backoff : backoff + 4'd1;
  wire ws_agreed = ev_ws_valid && (cfg_wscale != WSCALE_OFF);
  wire ts_agreed = ev_ts_valid && cfg_ts_offer;
  wire [31:0] max_wnd_next = f_wnd_above_max ? wnd_scaled : max_snd_wnd;
  wire txe_rst = (ev_kind == MST_TXE_CTRL) && (ev_ctrl == MST_CTRL_RST[2:0]);

  assign state_changed = (next_rec[REC_STATE+:4] != state);

  reg [3:0] st;  // state after the ACK step of this event
  reg       ack_now;
  reg       go_closed;
  reg       data_ok;
  reg       rst_reply;
  reg       back_to_listen;
  reg       challenge;

  always @(*) begin
    next_rec     = cur_rec;
    ctrl_set     = 8'd0;
    ctrl_clr     = 8'd0;
    retx_set     = 1'b0;
    retx_clr     = 1'b0;
    init_valid   = 1'b0;
    bump_valid   = 1'b0;
    rxc_commit   = 1'b0;
    rxc_trim     = 11'd0;
    rxc_len      = 11'd0;
    rxc_seq      = rcv_nxt;
    reset_stb    = 1'b0;
    sample_valid = 1'b0;
    cmd_err      = 1'b0;
    ack_now      = 1'b0;
    go_closed    = 1'b0;
    data_ok      = 1'b0;
    rst_reply    = 1'b0;
    back_to_listen = 1'b0;
    challenge    = 1'b0;
    cack_request = 1'b0;
    closed_reply = 1'b0;
    st           = state;

    case (ev_type)

      // RECEIVED SEGMENT
      EV_RX: begin
        case (state)
          // The session closed while the summary waited. The reply is that of a segment
          // without a connection.
          MST_STATE_CLOSED: begin
            closed_reply = !seg_rst;
          end

          MST_STATE_LISTEN: begin
            if (seg_rst) begin
            end else if (seg_ack) begin
              rst_reply = 1'b1;
            end else if (seg_syn) begin
              next_rec[REC_STATE+:4] = MST_STATE_SYN_RCVD;
              next_rec[REC_ISS+:32] = iss_choice;
              next_rec[REC_SND_UNA+:32] = iss_choice;
              next_rec[REC_RCV_NXT+:32] = seq_plus_one;
              next_rec[REC_LAST_ACK+:32] = seq_plus_one;
              next_rec[REC_RADV+:32] = seq_plus_one;
              next_rec[REC_PEER_MSS+:16] = syn_mss;
              next_rec[REC_CWND+:32] = syn_cwnd;
              next_rec[REC_WS_OK] = ws_agreed;
              next_rec[REC_SND_WS+:4]     = ws_agreed ? ((ev_ws > WSCALE_MAX) ? WSCALE_MAX : ev_ws) : 4'd0;
              next_rec[REC_RCV_WS+:4] = ws_agreed ? cfg_wscale : 4'd0;
              next_rec[REC_TS_ON] = ts_agreed;
              next_rec[REC_TS_RECENT+:32] = ts_agreed ? ev_tsval : 32'd0;
              init_valid = 1'b1;
              ctrl_set[MST_CTRL_SYNACK] = 1'b1;
            end
          end

          MST_STATE_SYN_SENT: begin
            if (seg_ack && !(f_ack_gt_iss && f_ack_le_nxt)) begin
              rst_reply = !seg_rst;
            end else if (seg_rst) begin
              if (seg_ack) begin
                go_closed = 1'b1;
                reset_stb = 1'b1;
              end
            end else if (seg_syn) begin
              next_rec[REC_RCV_NXT+:32] = seq_plus_one;
              next_rec[REC_RADV+:32] = syn_radv;
              next_rec[REC_PEER_MSS+:16] = syn_mss;
              next_rec[REC_CWND+:32] = syn_cwnd;
              next_rec[REC_WS_OK] = ws_agreed;
              next_rec[REC_SND_WS+:4]     = ws_agreed ? ((ev_ws > WSCALE_MAX) ? WSCALE_MAX : ev_ws) : 4'd0;
              next_rec[REC_RCV_WS+:4] = ws_agreed ? cfg_wscale : 4'd0;
              next_rec[REC_TS_ON] = ts_agreed;
              next_rec[REC_TS_RECENT+:32] = ts_agreed ? ev_tsval : 32'd0;
              next_rec[REC_RTO_ON] = 1'b0;
              next_rec[REC_BACKOFF+:4] = 4'd0;
              next_rec[REC_RETRIES+:4] = 4'd0;
              ctrl_clr[MST_CTRL_SYN] = 1'b1;
              if (seg_ack) begin
                next_rec[REC_STATE+:4]        = MST_STATE_ESTABLISHED;
                next_rec[REC_SND_UNA+:32]     = ev_ack;
                next_rec[REC_SND_WND+:32]     = wnd_scaled;
                next_rec[REC_MAX_SND_WND+:32] = max_wnd_next;
                next_rec[REC_WL1+:32]         = ev_seq;
                next_rec[REC_WL2+:32]         = ev_ack;
                next_rec[REC_IDLE_ON]         = cfg_keepalive_on;
                next_rec[REC_IDLE_DL+:32]     = idle_dl_keep;
                ack_now                       = 1'b1;

                // Payload of the SYN-ACK, acknowledged by the ACK that completes the handshake
                rxc_commit                    = (syn_keep != 11'd0);
                rxc_len                       = syn_keep;
                rxc_seq                       = seq_plus_one;
                next_rec[REC_RCV_NXT+:32]     = syn_rcv_nxt;
                next_rec[REC_RX_AVAIL+:24]    = rx_avail - {13'd0, syn_keep};

                // A FIN behind the whole payload is taken as in ESTABLISHED (RFC 9293 section
                // 3.10.7.3), and the handshake ACK acknowledges it.
                if (seg_fin && f_syn_keep_full) begin
                  next_rec[REC_STATE+:4]    = MST_STATE_CLOSE_WAIT;
                  next_rec[REC_RCV_NXT+:32] = syn_rcv_nxt_fin;
                end
              end else begin
                next_rec[REC_STATE+:4]    = MST_STATE_SYN_RCVD;
                ctrl_set[MST_CTRL_SYNACK] = 1'b1;
              end
            end
          end

          default: begin
            if (seg_rst) begin
              // An exact RST resets and one inside the window draws a challenge ACK (RFC 5961)
              if (f_seq_eq) begin
                reset_stb = 1'b1;
                if (state == MST_STATE_SYN_RCVD && passive) begin
                  back_to_listen = 1'b1;
                end else begin
                  go_closed = 1'b1;
                end
              end else if (f_seq_in_wnd) begin
                challenge = 1'b1;
              end
            end else if (seg_syn) begin
              // RFC 9293 section 3.10.7.4 returns a passive SYN-RCVD to LISTEN on an acceptable
              // SYN. Elsewhere a SYN draws a challenge ACK whatever its sequence number.
              if (state == MST_STATE_SYN_RCVD && passive) begin
                if (!f_paws_fail && in_window) begin
                  reset_stb      = 1'b1;
                  back_to_listen = 1'b1;
                end else begin
                  ack_now = 1'b1;
                end
              end else begin
                challenge = 1'b1;
              end
            end else if (f_paws_fail || !in_window) begin
              ack_now = 1'b1;
              // A retransmitted FIN in TIME-WAIT restarts the 2 MSL wait.
              if (state == MST_STATE_TIME_WAIT && seg_fin && !f_paws_fail) begin
                next_rec[REC_IDLE_DL+:32] = idle_dl_wait;
              end
            end else if (seg_ack) begin

              // ACK STEP
              if (state == MST_STATE_SYN_RCVD) begin
                if (f_ack_gt_una && f_ack_le_nxt) begin
                  st                            = MST_STATE_ESTABLISHED;
                  data_ok                       = 1'b1;
                  next_rec[REC_SND_UNA+:32]     = ev_ack;
                  next_rec[REC_SND_WND+:32]     = wnd_scaled;
                  next_rec[REC_MAX_SND_WND+:32] = max_wnd_next;
                  next_rec[REC_WL1+:32]         = ev_seq;
                  next_rec[REC_WL2+:32]         = ev_ack;
                  next_rec[REC_RTO_ON]          = 1'b0;
                  next_rec[REC_BACKOFF+:4]      = 4'd0;
                  next_rec[REC_RETRIES+:4]      = 4'd0;
                  ctrl_clr[MST_CTRL_SYNACK]     = 1'b1;
                end else begin
                  rst_reply = 1'b1;
                end
              end else if (f_ack_too_old) begin
                // RFC 5961 section 5: an ACK below SND.UNA - MAX.SND.WND is dropped with a
                // challenge ACK.
                challenge = 1'b1;
              end else if (!f_ack_le_nxt) begin
                ack_now = 1'b1;
              end else begin
                data_ok = 1'b1;
                if (f_ack_gt_una) begin
                  next_rec[REC_SND_UNA+:32] = ev_ack;
                  next_rec[REC_DUPACKS+:2]  = 2'd0;
                  next_rec[REC_BACKOFF+:4]  = 4'd0;
                  if (rtt_timing && f_ack_covers_rtt) begin
                    sample_valid             = 1'b1;
                    next_rec[REC_RTT_TIMING] = 1'b0;
                    next_rec[REC_RTT_FIRST]  = 1'b0;
                  end
                  if (recovery) begin
                    next_rec[REC_CWND+:32]        = ssthresh;
                    next_rec[REC_RECOVERY]        = 1'b0;
                    next_rec[REC_ACKED_BYTES+:32] = 32'd0;
                  end else if (f_below_ssthresh) begin
                    next_rec[REC_CWND+:32] = cwnd_slow_start;
                  end else if (f_ca_step) begin
                    next_rec[REC_CWND+:32]        = cwnd_plus_mss;
                    next_rec[REC_ACKED_BYTES+:32] = 32'd0;
                  end else begin
                    next_rec[REC_ACKED_BYTES+:32] = acked_sum;
                  end
                  if (f_all_acked) begin
                    next_rec[REC_RTO_ON] = 1'b0;
                    retx_clr             = 1'b1;
                  end else begin
                    next_rec[REC_RTO_ON]    = 1'b1;
                    next_rec[REC_PERSIST]   = 1'b0;
                    next_rec[REC_RTO_DL+:32] = rto_dl_zero;
                  end
                end else if (f_ack_eq_una && seg_empty && f_wnd_same && !f_flight_zero) begin
                  // RFC 5681 duplicate ACK
                  if (dupacks == 2'd2) begin
                    next_rec[REC_DUPACKS+:2]   = 2'd3;
                    next_rec[REC_SSTHRESH+:32] = ssthresh_loss;
                    next_rec[REC_CWND+:32]     = cwnd_fast;
                    next_rec[REC_RECOVERY]     = 1'b1;
                    next_rec[REC_RTT_TIMING]   = 1'b0;
                    retx_set                   = 1'b1;
                  end else if (dupacks == 2'd3) begin
                    next_rec[REC_CWND+:32] = cwnd_plus_mss;
                  end else begin
                    next_rec[REC_DUPACKS+:2] = dupacks + 2'd1;
                  end
                end
                if (!f_ack_lt_una && (f_wl1_lt || (f_wl1_eq && f_wl2_le))) begin
                  next_rec[REC_SND_WND+:32]     = wnd_scaled;
                  next_rec[REC_MAX_SND_WND+:32] = max_wnd_next;
                  next_rec[REC_WL1+:32]         = ev_seq;
                  next_rec[REC_WL2+:32]         = ev_ack;
                  if (persist && wnd_scaled != 32'd0) begin
                    next_rec[REC_RTO_ON]     = 1'b0;
                    next_rec[REC_PERSIST]    = 1'b0;
                    next_rec[REC_BACKOFF+:4] = 4'd0;
                  end
                end

                // OUR FIN ACKNOWLEDGED
                if (fin_sent && f_ack_covers_fin) begin
                  case (state)
                    MST_STATE_FIN_WAIT_1: st = MST_STATE_FIN_WAIT_2;
                    MST_STATE_CLOSING: st = MST_STATE_TIME_WAIT;
                    MST_STATE_LAST_ACK: go_closed = 1'b1;
                    default: ;
                  endcase
                  next_rec[REC_RTO_ON] = 1'b0;
                end
              end

              if (data_ok && !go_closed) begin
                if (ts_on && ev_ts_valid && f_seq_le_last_ack) begin
                  next_rec[REC_TS_RECENT+:32] = ev_tsval;
                end
                if (st != MST_STATE_TIME_WAIT) begin
                  next_rec[REC_RETRIES+:4]  = 4'd0;
                  next_rec[REC_IDLE_ON]     = cfg_keepalive_on;
                  next_rec[REC_IDLE_DL+:32] = idle_dl_keep;
                end

                // SEGMENT TEXT
                if (st == MST_STATE_ESTABLISHED || st == MST_STATE_FIN_WAIT_1 ||
                    st == MST_STATE_FIN_WAIT_2) begin
                  if (seg_data) begin
                    if (f_seq_after || f_trim_all) begin
                      ack_now = 1'b1;
                    end else begin
                      rxc_commit                 = (keep != 11'd0);
                      rxc_trim                   = trim;
                      rxc_len                    = keep;
                      next_rec[REC_RCV_NXT+:32]  = rcv_nxt_data;
                      next_rec[REC_RX_AVAIL+:24] = rx_avail - {13'd0, keep};
                      if (!f_keep_full || delack_on) begin
                        ack_now = 1'b1;
                      end else begin
                        next_rec[REC_DELACK_ON]     = 1'b1;
                        next_rec[REC_DELACK_DL+:32] = delack_dl;
                      end
                    end
                  end

                  // FIN
                  if (seg_fin) begin
                    ack_now = 1'b1;
                    if (!f_seq_after && f_back_le_len && f_keep_full) begin
                      next_rec[REC_RCV_NXT+:32] = rcv_nxt_fin;
                      case (st)
                        MST_STATE_ESTABLISHED: st = MST_STATE_CLOSE_WAIT;
                        MST_STATE_FIN_WAIT_1: st = MST_STATE_CLOSING;
                        default: st = MST_STATE_TIME_WAIT;
                      endcase
                    end
                  end
                end
              end

              if (!go_closed) begin
                next_rec[REC_STATE+:4] = st;
                if (st == MST_STATE_TIME_WAIT) begin
                  next_rec[REC_IDLE_ON]     = 1'b1;
                  next_rec[REC_IDLE_DL+:32] = idle_dl_wait;
                  next_rec[REC_RTO_ON]      = 1'b0;
                end
              end
            end
          end
        endcase
      end

      // TRANSMIT EVENT
      EV_TX: begin
        if (ev_kind == MST_TXE_BLOCKED) begin
          if (!rto_on && f_flight_zero) begin
            next_rec[REC_RTO_ON]     = 1'b1;
            next_rec[REC_PERSIST]    = 1'b1;
            next_rec[REC_BACKOFF+:4] = 4'd0;
            next_rec[REC_RTO_DL+:32] = rto_dl_zero;
          end
        end else if (ev_good) begin
          // The ACK field of a RST,ACK reply is not RCV.NXT.
          if (ev_flags[MST_TCP_ACK] && !txe_rst) begin
            next_rec[REC_LAST_ACK+:32] = ev_ack;
            if (f_txe_ack_cur && f_txe_wnd_cover) begin
              ctrl_clr[MST_CTRL_ACK]  = 1'b1;
              next_rec[REC_DELACK_ON] = 1'b0;
            end
            // No ACK of this connection leaves in SYN-SENT, so an event seen there belongs to
            // a frame of the previous connection.
            if (f_tx_edge_later && state != MST_STATE_SYN_SENT) begin
              next_rec[REC_RADV+:32] = tx_edge;
            end
          end

          // A SYN shows its window before RCV.NXT is known, so the edge is kept as an offset.
          if (ev_kind == MST_TXE_CTRL && ev_ctrl == MST_CTRL_SYN[2:0] &&
              state == MST_STATE_SYN_SENT) begin
            next_rec[REC_RADV+:32] = tx_edge;
          end
          case (ev_kind)
            MST_TXE_ORDER, MST_TXE_HOST: begin
              if (!rto_on || persist) begin
                next_rec[REC_RTO_ON]     = 1'b1;
                next_rec[REC_PERSIST]    = 1'b0;
                next_rec[REC_RTO_DL+:32] = rto_dl_cur;
              end
              if (!rtt_timing) begin
                next_rec[REC_RTT_TIMING]    = 1'b1;
                next_rec[REC_RTT_SEQ+:32]   = tx_end;
                next_rec[REC_RTT_START+:32] = now;
              end
            end
            MST_TXE_RETX: begin
              retx_clr                 = 1'b1;
              next_rec[REC_RTT_TIMING] = 1'b0;
              if (!rto_on) begin
                next_rec[REC_RTO_ON]     = 1'b1;
                next_rec[REC_RTO_DL+:32] = rto_dl_cur;
              end
            end
            MST_TXE_CTRL: begin
              if (ev_ctrl != MST_CTRL_ACK[2:0]) begin
                ctrl_clr[ev_ctrl] = 1'b1;
              end
              if (ev_ctrl == MST_CTRL_FIN[2:0]) begin
                next_rec[REC_FIN_WANT] = 1'b0;
                if (!fin_sent) begin
                  next_rec[REC_FIN_SENT]    = 1'b1;
                  next_rec[REC_FIN_SEQ+:32] = ev_seq;
                  bump_valid                = 1'b1;
                end
              end
              if ((ev_ctrl == MST_CTRL_SYN[2:0] || ev_ctrl == MST_CTRL_SYNACK[2:0] ||
                   ev_ctrl == MST_CTRL_FIN[2:0]) && (!rto_on || persist)) begin
                next_rec[REC_RTO_ON]     = 1'b1;
                next_rec[REC_PERSIST]    = 1'b0;
                next_rec[REC_RTO_DL+:32] = rto_dl_cur;
              end
            end
            default: ;
          endcase
        end
      end

      // HOST COMMAND
      EV_CMD: begin
        case (ev_kind)
          MST_CMD_OPEN, MST_CMD_LISTEN: begin
            if (state != MST_STATE_CLOSED) begin
              cmd_err = 1'b1;
            end else begin
              // A RST still owed to the previous connection is dropped, because its
              // SND.NXT form would take the new ISS.
              next_rec                   = {RECORD_W{1'b0}};
              ctrl_clr                   = CTRL_ALL;
              next_rec[REC_RTT_FIRST]    = 1'b1;
              next_rec[REC_RX_AVAIL+:24] = cfg_quota;
              next_rec[REC_PEER_MSS+:16] = DEFAULT_MSS;
              next_rec[REC_SSTHRESH+:32] = 32'hffff_ffff;
              if (ev_kind == MST_CMD_OPEN) begin
                next_rec[REC_STATE+:4]    = MST_STATE_SYN_SENT;
                next_rec[REC_ISS+:32]     = iss_choice;
                next_rec[REC_SND_UNA+:32] = iss_choice;
                init_valid                = 1'b1;
                ctrl_set[MST_CTRL_SYN]    = 1'b1;
              end else begin
                next_rec[REC_STATE+:4] = MST_STATE_LISTEN;
                next_rec[REC_PASSIVE]  = 1'b1;
              end
            end
          end
          MST_CMD_CLOSE: begin
            case (state)
              MST_STATE_LISTEN, MST_STATE_SYN_SENT: go_closed = 1'b1;
              MST_STATE_SYN_RCVD, MST_STATE_ESTABLISHED: begin
                next_rec[REC_STATE+:4] = MST_STATE_FIN_WAIT_1;
                next_rec[REC_FIN_WANT] = 1'b1;
              end
              MST_STATE_CLOSE_WAIT: begin
                next_rec[REC_STATE+:4] = MST_STATE_LAST_ACK;
                next_rec[REC_FIN_WANT] = 1'b1;
              end
              default: cmd_err = 1'b1;
            endcase
          end
          MST_CMD_ABORT: begin
            if (state != MST_STATE_CLOSED) begin
              go_closed = 1'b1;
              reset_stb = 1'b1;
              if (state == MST_STATE_SYN_RCVD || state == MST_STATE_ESTABLISHED ||
                  state == MST_STATE_FIN_WAIT_1 || state == MST_STATE_FIN_WAIT_2 ||
                  state == MST_STATE_CLOSE_WAIT) begin
                ctrl_set[MST_CTRL_RST]  = 1'b1;
                next_rec[REC_RST_REPLY] = 1'b0;
              end
            end
          end
          MST_CMD_CREDIT: begin
            next_rec[REC_RX_AVAIL+:24] = credit_avail;
            if (f_credit_update && (state == MST_STATE_ESTABLISHED ||
                                   state == MST_STATE_FIN_WAIT_1 ||
                                   state == MST_STATE_FIN_WAIT_2)) begin
              ack_now = 1'b1;
            end
          end
          default: cmd_err = 1'b1;
        endcase
      end

      // TIMER EXPIRY, RECHECKED AGAINST THE CURRENT DEADLINES
      default: begin
        if (ev_kind[TMR_RTO] && f_rto_due) begin
          if (persist) begin
            ctrl_set[MST_CTRL_PROBE] = 1'b1;
            next_rec[REC_BACKOFF+:4] = backoff_up;
            next_rec[REC_RTO_DL+:32] = rto_dl_next;
          end else if (state == MST_STATE_SYN_SENT || state == MST_STATE_SYN_RCVD) begin
            if (retries >= cfg_syn_retries) begin
              go_closed = 1'b1;
              reset_stb = 1'b1;
            end else begin
              next_rec[REC_RETRIES+:4] = retries + 4'd1;
              next_rec[REC_BACKOFF+:4] = backoff_up;
              next_rec[REC_RTO_DL+:32] = rto_dl_next;
              if (state == MST_STATE_SYN_SENT) begin
                ctrl_set[MST_CTRL_SYN] = 1'b1;
              end else begin
                ctrl_set[MST_CTRL_SYNACK] = 1'b1;
              end
            end
          end else if (!f_flight_zero) begin
            next_rec[REC_SSTHRESH+:32]    = ssthresh_loss;
            next_rec[REC_CWND+:32]        = {16'd0, smss};
            next_rec[REC_RECOVERY]        = 1'b0;
            next_rec[REC_DUPACKS+:2]      = 2'd0;
            next_rec[REC_RTT_TIMING]      = 1'b0;
            next_rec[REC_ACKED_BYTES+:32] = 32'd0;
            next_rec[REC_BACKOFF+:4]      = backoff_up;
            next_rec[REC_RTO_DL+:32]      = rto_dl_next;
            if (fin_sent && f_una_at_fin) begin
              next_rec[REC_FIN_WANT] = 1'b1;
            end else begin
              retx_set = 1'b1;
            end
          end else begin
            next_rec[REC_RTO_ON] = 1'b0;
          end
        end
        if (ev_kind[TMR_DELACK] && f_delack_due) begin
          ack_now = 1'b1;
        end
        if (ev_kind[TMR_IDLE] && f_idle_due) begin
          if (state == MST_STATE_TIME_WAIT) begin
            go_closed = 1'b1;
          end else if (state == MST_STATE_ESTABLISHED || state == MST_STATE_CLOSE_WAIT ||
                       state == MST_STATE_FIN_WAIT_2) begin
            if (retries >= KEEPALIVE_PROBES) begin
              go_closed = 1'b1;
              reset_stb = 1'b1;
            end else begin
              ctrl_set[MST_CTRL_KEEPALIVE] = 1'b1;
              next_rec[REC_RETRIES+:4]     = retries + 4'd1;
              next_rec[REC_IDLE_DL+:32]    = idle_dl_keep;
            end
          end else begin
            next_rec[REC_IDLE_ON] = 1'b0;
          end
        end
      end
    endcase

    // BACK TO LISTEN
    if (back_to_listen) begin
      next_rec[REC_STATE+:4]   = MST_STATE_LISTEN;
      next_rec[REC_RTO_ON]     = 1'b0;
      next_rec[REC_BACKOFF+:4] = 4'd0;
      next_rec[REC_RETRIES+:4] = 4'd0;
      ctrl_clr                 = CTRL_ALL;
    end

    // CHALLENGE ACK, SUBJECT TO THE LIMIT
    if (challenge) begin
      cack_request = 1'b1;
      if (cack_allow) begin
        ack_now = 1'b1;
      end
    end

    // PENDING ACK
    if (ack_now) begin
      ctrl_set[MST_CTRL_ACK]  = 1'b1;
      next_rec[REC_DELACK_ON] = 1'b0;
    end

    // RESET REPLY
    if (rst_reply) begin
      ctrl_set[MST_CTRL_RST]     = 1'b1;
      next_rec[REC_RST_REPLY]    = 1'b1;
      next_rec[REC_RST_ACK_FORM] = !seg_ack;
      next_rec[REC_RST_SEQ+:32]  = seg_ack ? ev_ack : seq_end;
    end

    // CLOSED
    if (go_closed) begin
      next_rec[REC_STATE+:4]  = MST_STATE_CLOSED;
      next_rec[REC_FIN_WANT]  = 1'b0;
      next_rec[REC_RTO_ON]    = 1'b0;
      next_rec[REC_DELACK_ON] = 1'b0;
      next_rec[REC_IDLE_ON]   = 1'b0;
      ctrl_clr                = CTRL_ALL;
      ctrl_set                = ctrl_set & (8'd1 << MST_CTRL_RST);
      retx_clr                = 1'b1;
      retx_set                = 1'b0;
    end
  end

endmodule
