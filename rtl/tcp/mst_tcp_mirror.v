// Read-port mirrors of the connection records and the advertised window of each session.
module mst_tcp_mirror #(
    parameter integer SESSIONS = 64,
    parameter integer RECORD_W = 684
) (
    input wire clk,
    input wire rst,

    // RECORD WRITE
    input wire                c_valid,
    input wire [         5:0] c_session,
    input wire [RECORD_W-1:0] next_rec,
    input wire [        23:0] sws_threshold,
    input wire [SESSIONS-1:0] written,        // record written since reset

    // WINDOW OF THE COMPARE STAGE
    input  wire [ 5:0] p_session,
    output wire [15:0] wnd_cur_field,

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
    output wire        eng_mss_wr_open,

    // STATUS READ PORT
    input  wire [ 5:0] stb_status_session,
    output wire [ 3:0] eng_st_state,
    output wire [31:0] eng_st_snd_una,
    output wire [31:0] eng_st_rcv_nxt,
    output wire [31:0] eng_st_snd_wnd,
    output wire [31:0] eng_st_cwnd,
    output wire        status_rtt_first,    // no RTT sample yet in this connection

    // DEADLINE SCAN READ PORT
    input  wire        tmr_scan_valid,
    input  wire [ 5:0] tmr_scan_session,
    output wire        eng_scan_rto_on,
    output wire [31:0] eng_scan_rto_dl,
    output wire        eng_scan_delack_on,
    output wire [31:0] eng_scan_delack_dl,
    output wire        eng_scan_idle_on,
    output wire [31:0] eng_scan_idle_dl
);

  `include "mst_defs.vh"
  `include "../tcp/mst_tcp_record.vh"

  localparam integer SESSION_W = 6;
  localparam integer VIEW_W = 32 + 32 + 1 + 32 + 4 + 32 + 16 + 1 + 1 + 1 + 1 + 32;
  localparam integer STATUS_W = 4 + 32 + 32 + 32 + 32 + 1;
  localparam integer SCAN_W = 3 * 33;

  // Only the fields shown on the read ports are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RECORD_W-1:0] unused_next_rec = next_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE-BACK FIELDS
  wire [3:0] n_state = next_rec[REC_STATE+:4];
  wire [31:0] n_snd_una = next_rec[REC_SND_UNA+:32];
  wire [31:0] n_snd_wnd = next_rec[REC_SND_WND+:32];
  wire [31:0] n_cwnd = next_rec[REC_CWND+:32];
  wire [31:0] n_rcv_nxt = next_rec[REC_RCV_NXT+:32];

  // MIRROR RAMS
  wire [VIEW_W-1:0] view_wr_data = {
    n_rcv_nxt,
    next_rec[REC_TS_RECENT+:32],
    next_rec[REC_TS_ON],
    n_snd_una,
    n_state,
    next_rec[REC_ISS+:32],
    next_rec[REC_PEER_MSS+:16],
    next_rec[REC_FIN_SENT],
    next_rec[REC_WS_OK],
    next_rec[REC_RST_REPLY],
    next_rec[REC_RST_ACK_FORM],
    next_rec[REC_RST_SEQ+:32]
  };
  wire [STATUS_W-1:0] status_wr_data = {
    n_state, n_snd_una, n_rcv_nxt, n_snd_wnd, n_cwnd, next_rec[REC_RTT_FIRST]
  };
  wire [SCAN_W-1:0] scan_wr_data = {
    next_rec[REC_IDLE_DL+:32],
    next_rec[REC_IDLE_ON],
    next_rec[REC_DELACK_DL+:32],
    next_rec[REC_DELACK_ON],
    next_rec[REC_RTO_DL+:32],
    next_rec[REC_RTO_ON]
  };
  wire [VIEW_W-1:0] view_rd_data;
  wire [STATUS_W-1:0] status_rd_data;
  wire [SCAN_W-1:0] scan_rd_data;
  reg view_written_reg;
  reg status_written_reg;
  reg scan_written_reg;

  mst_ram_1r1w #(
      .WIDTH(VIEW_W),
      .DEPTH(SESSIONS)
  ) u_view_ram (
      .clk    (clk),
      .wr_en  (c_valid),
      .wr_addr(c_session),
      .wr_data(view_wr_data),
      .rd_en  (1'b1),
      .rd_addr(bld_eng_session),
      .rd_data(view_rd_data)
  );

  mst_ram_1r1w #(
      .WIDTH(STATUS_W),
      .DEPTH(SESSIONS)
  ) u_status_ram (
      .clk    (clk),
      .wr_en  (c_valid),
      .wr_addr(c_session),
      .wr_data(status_wr_data),
      .rd_en  (1'b1),
      .rd_addr(stb_status_session),
      .rd_data(status_rd_data)
  );

  mst_ram_1r1w #(
      .WIDTH(SCAN_W),
      .DEPTH(SESSIONS)
  ) u_scan_ram (
      .clk    (clk),
      .wr_en  (c_valid),
      .wr_addr(c_session),
      .wr_data(scan_wr_data),
      .rd_en  (tmr_scan_valid),
      .rd_addr(tmr_scan_session),
      .rd_data(scan_rd_data)
  );

  // A session not written since reset reads as zero.
  always @(posedge clk) begin
    if (rst) begin
      view_written_reg   <= 1'b0;
      status_written_reg <= 1'b0;
      scan_written_reg   <= 1'b0;
    end else begin
      view_written_reg   <= written[bld_eng_session];
      status_written_reg <= written[stb_status_session];
      if (tmr_scan_valid) begin
        scan_written_reg <= written[tmr_scan_session];
      end
    end
  end

  // DEADLINE SCAN PORT
  wire [SCAN_W-1:0] scan = scan_written_reg ? scan_rd_data : {SCAN_W{1'b0}};

  assign eng_scan_rto_on    = scan[0];
  assign eng_scan_rto_dl    = scan[32:1];
  assign eng_scan_delack_on = scan[33];
  assign eng_scan_delack_dl = scan[65:34];
  assign eng_scan_idle_on   = scan[66];
  assign eng_scan_idle_dl   = scan[98:67];

  // TIMESTAMP FLAGS
  // Written with the record, so the builder sees a negotiated option from the next cycle on
  // without a read of the view port.
  reg [SESSIONS-1:0] ts_on_reg;

  always @(posedge clk) begin
    if (rst) begin
      ts_on_reg <= {SESSIONS{1'b0}};
    end else if (c_valid) begin
      ts_on_reg[c_session] <= next_rec[REC_TS_ON];
    end
  end

  assign eng_ts_on_vec = ts_on_reg;

  // VIEW PORT
  wire [VIEW_W-1:0] view = view_written_reg ? view_rd_data : {VIEW_W{1'b0}};

  assign eng_rcv_nxt       = view[VIEW_W-1-:32];
  assign eng_ts_recent     = view[VIEW_W-33-:32];
  assign eng_ts_on         = view[VIEW_W-65];
  assign eng_snd_una       = view[VIEW_W-66-:32];
  assign eng_state         = view[VIEW_W-98-:4];
  assign eng_iss           = view[VIEW_W-102-:32];
  assign eng_mss           = view[VIEW_W-134-:16];
  assign eng_fin_sent      = view[35];
  assign eng_snd_wscale_ok = view[34];
  assign eng_rst_reply     = view[33];
  assign eng_rst_ack_form  = view[32];
  assign eng_rst_seq       = view[31:0];

  // ADVERTISED WINDOW
  // The window field of the written record is computed in the cycle after the write and kept in
  // two small RAMs, one read by the builder and one by the compare stage. A read that meets the
  // computing cycle of its session takes the new field from the stage, so the field always
  // matches the RCV.NXT of the view.
  reg                 wnd_valid_reg;
  reg [SESSION_W-1:0] wnd_session_reg;
  reg [         31:0] wnd_rcv_nxt_reg;
  reg [         23:0] wnd_avail_reg;
  reg [         31:0] wnd_radv_reg;
  reg [          3:0] wnd_scale_reg;
  reg                 wnd_syn_reg;
  reg [         23:0] wnd_threshold_reg;

  always @(posedge clk) begin
    if (rst) begin
      wnd_valid_reg <= 1'b0;
    end else begin
      wnd_valid_reg <= c_valid;
    end
    wnd_session_reg   <= c_session;
    wnd_rcv_nxt_reg   <= n_rcv_nxt;
    wnd_avail_reg     <= next_rec[REC_RX_AVAIL+:24];
    wnd_radv_reg      <= next_rec[REC_RADV+:32];
    wnd_scale_reg     <= next_rec[REC_WS_OK] ? next_rec[REC_RCV_WS+:4] : 4'd0;
    wnd_syn_reg       <= (n_state == MST_STATE_SYN_SENT) || (n_state == MST_STATE_SYN_RCVD);
    wnd_threshold_reg <= sws_threshold;
  end

  // R - R.adv and R.adv - RCV.NXT, as modulo 2^32 differences
  wire [31:0] wnd_space_ahead = wnd_rcv_nxt_reg + {8'd0, wnd_avail_reg} - wnd_radv_reg;
  wire [31:0] wnd_radv_ahead = wnd_radv_reg - wnd_rcv_nxt_reg;
  wire wnd_open = !wnd_space_ahead[31] && (wnd_space_ahead >= {8'd0, wnd_threshold_reg});
  wire [31:0] wnd_kept = wnd_radv_ahead[31] ? 32'd0 : wnd_radv_ahead;
  wire [31:0] wnd_kept_scaled = wnd_kept >> wnd_scale_reg;
  wire [23:0] wnd_avail_scaled = wnd_avail_reg >> wnd_scale_reg;
  wire [15:0] wnd_kept_field = (wnd_kept_scaled > 32'h0000_ffff) ? 16'hffff : wnd_kept_scaled[15:0];
  wire [15:0] wnd_avail_field = (wnd_avail_scaled > 24'h00_ffff) ? 16'hffff :
      wnd_avail_scaled[15:0];
  wire [15:0] wnd_syn_field = (wnd_avail_reg > 24'h00_ffff) ? 16'hffff : wnd_avail_reg[15:0];
  wire [15:0] wnd_field = wnd_syn_reg ? wnd_syn_field : wnd_open ? wnd_avail_field : wnd_kept_field;

  wire [15:0] wnd_view_rd_data;
  wire [15:0] wnd_cur_rd_data;
  reg wnd_view_hit_reg;
  reg wnd_cur_hit_reg;
  reg [15:0] wnd_fwd_reg;  // field of the last write, for both read ports
  reg wnd_cur_written_reg;

  mst_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(SESSIONS)
  ) u_wnd_view_ram (
      .clk    (clk),
      .wr_en  (wnd_valid_reg),
      .wr_addr(wnd_session_reg),
      .wr_data(wnd_field),
      .rd_en  (1'b1),
      .rd_addr(bld_eng_session),
      .rd_data(wnd_view_rd_data)
  );

  mst_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(SESSIONS)
  ) u_wnd_cur_ram (
      .clk    (clk),
      .wr_en  (wnd_valid_reg),
      .wr_addr(wnd_session_reg),
      .wr_data(wnd_field),
      .rd_en  (1'b1),
      .rd_addr(p_session),
      .rd_data(wnd_cur_rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      wnd_view_hit_reg    <= 1'b0;
      wnd_cur_hit_reg     <= 1'b0;
      wnd_cur_written_reg <= 1'b0;
    end else begin
      wnd_view_hit_reg    <= wnd_valid_reg && (wnd_session_reg == bld_eng_session);
      wnd_cur_hit_reg     <= wnd_valid_reg && (wnd_session_reg == p_session);
      wnd_cur_written_reg <= written[p_session];
    end
    wnd_fwd_reg <= wnd_field;
  end

  assign eng_rcv_wnd = wnd_view_hit_reg ? wnd_fwd_reg : view_written_reg ? wnd_view_rd_data : 16'd0;
  assign wnd_cur_field = wnd_cur_hit_reg ? wnd_fwd_reg :
      wnd_cur_written_reg ? wnd_cur_rd_data : 16'd0;

  // SEND MSS PORT
  assign eng_mss_wr_valid = c_valid;
  assign eng_mss_wr_session = c_session;
  assign eng_mss_wr_mss = next_rec[REC_PEER_MSS+:16];
  assign eng_mss_wr_ts = next_rec[REC_TS_ON];
  assign eng_mss_wr_open = (n_state == MST_STATE_ESTABLISHED) || (n_state == MST_STATE_CLOSE_WAIT);

  // STATUS PORT
  wire [STATUS_W-1:0] status = status_written_reg ? status_rd_data : {STATUS_W{1'b0}};

  assign eng_st_state     = status[STATUS_W-1-:4];
  assign eng_st_snd_una   = status[STATUS_W-5-:32];
  assign eng_st_rcv_nxt   = status[STATUS_W-37-:32];
  assign eng_st_snd_wnd   = status[STATUS_W-69-:32];
  assign eng_st_cwnd      = status[STATUS_W-101-:32];
  assign status_rtt_first = status[0];

endmodule
