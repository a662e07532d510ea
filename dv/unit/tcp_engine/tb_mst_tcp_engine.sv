// Session engine test against a reference TCP state model written here.
module tb_mst_tcp_engine;

  `include "mst_defs.vh"

  localparam int S = 64;
  localparam int TICK = 16;  // cycles per timer tick
  localparam int TS_PRESCALE = 4;  // timer ticks per timestamp tick
  localparam int RTO_INIT = 60;  // timer ticks
  localparam int RTO_MAX = 400;
  localparam int DELACK = 8;  // timer ticks
  localparam int MSL = 10;
  localparam int SYN_RETRIES = 2;
  localparam int HW = 6;
  localparam int ISS_HASH_CYCLES = 17;  // SipHash-2-4 of 12 bytes at half a SipRound a cycle

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.28 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) $fatal(1, "watchdog: engine test did not finish");
  end

  // DUT PORTS
  logic [15:0] cfg_tick_cycles = TICK;
  logic [15:0] cfg_ts_prescale = TS_PRESCALE;
  logic [31:0] cfg_rto_init = RTO_INIT;
  logic [31:0] cfg_rto_min = RTO_INIT;  // samples stay below it, so RTO is RTO_INIT << backoff
  logic [31:0] cfg_rto_max = RTO_MAX;
  logic [31:0] cfg_delack_ticks = DELACK;
  logic [31:0] cfg_keepalive_idle = 0;
  logic [31:0] cfg_msl_ticks = MSL;
  logic [ 3:0] cfg_syn_retries = SYN_RETRIES;
  logic [15:0] cfg_cack_limit = 16'hffff;
  logic [31:0] cfg_cack_interval = 32'hffff_ffff;
  logic [31:0] cfg_local_ip = 32'hc0a8_0a01;
  logic [127:0] cfg_iss_key = 128'h0f0e0d0c_0b0a0908_07060504_03020100;
  logic [31:0] eng_cnt_cack_sent, eng_cnt_cack_dropped;
  logic eng_rsp_valid;
  logic [5:0] eng_rsp_session;
  logic [31:0] eng_rsp_peer_ip, eng_rsp_seq, eng_rsp_ack;
  logic [15:0] eng_rsp_peer_port, eng_rsp_local_port;
  logic [7:0] eng_rsp_flags;
  logic [10:0] eng_rsp_len;

  logic prs_sum_valid = 0, prs_sum_ready;
  logic [5:0] prs_sum_session;
  logic [31:0] prs_sum_seq, prs_sum_ack, prs_sum_tsval, prs_sum_tsecr;
  logic [7:0] prs_sum_flags;
  logic [15:0] prs_sum_wnd, prs_sum_mss;
  logic [10:0] prs_sum_len;
  logic prs_sum_mss_valid, prs_sum_ws_valid, prs_sum_ts_valid;
  logic [3:0] prs_sum_ws;
  logic [HW-1:0] prs_sum_handle;

  logic eng_rxc_valid, eng_rxc_commit;
  logic [HW-1:0] eng_rxc_handle;
  logic [10:0] eng_rxc_trim_front, eng_rxc_len;
  logic [31:0] eng_rxc_seq;

  logic bld_txe_valid = 0, bld_txe_good;
  logic [5:0] bld_txe_session;
  logic [2:0] bld_txe_kind, bld_txe_ctrl;
  logic [7:0] bld_txe_flags;
  logic [31:0] bld_txe_seq, bld_txe_ack, bld_txe_tsval;
  logic [10:0] bld_txe_len;
  logic [15:0] bld_txe_wnd, bld_txe_psum;

  logic reg_req = 0, reg_we, reg_sel_command;
  logic [19:0] reg_addr;
  logic [31:0] reg_wdata;
  logic [ 3:0] reg_wstrb;
  logic command_reg_ack, command_reg_err;
  logic [31:0] command_reg_rdata;

  logic [5:0] eng_tuple_session;
  logic [31:0] stb_tuple_peer_ip;
  logic [15:0] stb_tuple_peer_port, stb_tuple_local_port;

  logic [5:0] eng_stb_session;
  logic [23:0] stb_eng_quota;
  logic [15:0] stb_eng_mss;
  logic [3:0] stb_eng_wscale;
  logic stb_eng_ts_offer;

  logic [5:0] eng_sqa_session;
  logic [31:0] sqa_snd_nxt;
  logic eng_una_valid, eng_snd_init_valid, eng_snd_bump_valid;
  logic [5:0] eng_una_session, eng_snd_bump_session;
  logic [31:0] eng_una, eng_wnd, eng_snd_init;

  logic [S*8-1:0] eng_ctrl_req;
  logic [S-1:0] eng_retx_req, eng_sendable, eng_data_ok, eng_closed;
  logic eng_reset_stb;
  logic [5:0] eng_reset_session;
  logic [S-1:0] ord_busy = '0;
  logic [S-1:0] rtb_host_pending = '0;
  logic eng_evt_valid;
  logic [5:0] eng_evt_session;
  logic [3:0] eng_evt_state;

  logic [5:0] bld_eng_session = 0;
  logic [31:0] eng_rcv_nxt, eng_ts_recent, eng_snd_una, eng_iss;
  logic [15:0] eng_rcv_wnd, eng_mss;
  logic eng_ts_on, eng_snd_wscale_ok, eng_fin_sent;
  logic eng_rst_reply, eng_rst_ack_form;
  logic [31:0] eng_rst_seq;
  logic [3:0] eng_state;

  logic [5:0] stb_status_session = 0;
  logic [3:0] eng_st_state;
  logic [31:0] eng_st_snd_una, eng_st_rcv_nxt, eng_st_snd_wnd, eng_st_cwnd, eng_st_srtt, eng_st_rto;
  logic [31:0] ts_clock;

  mst_tcp_engine #(
      .SESSIONS(S),
      .HANDLE_W(HW)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .cfg_tick_cycles     (cfg_tick_cycles),
      .cfg_ts_prescale     (cfg_ts_prescale),
      .cfg_rto_init        (cfg_rto_init),
      .cfg_rto_min         (cfg_rto_min),
      .cfg_rto_max         (cfg_rto_max),
      .cfg_delack_ticks    (cfg_delack_ticks),
      .cfg_keepalive_idle  (cfg_keepalive_idle),
      .cfg_msl_ticks       (cfg_msl_ticks),
      .cfg_syn_retries     (cfg_syn_retries),
      .cfg_cack_limit      (cfg_cack_limit),
      .cfg_cack_interval   (cfg_cack_interval),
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
      .prs_sum_tsecr       (prs_sum_tsecr),
      .prs_sum_handle      (prs_sum_handle),
      .eng_rxc_valid       (eng_rxc_valid),
      .eng_rxc_handle      (eng_rxc_handle),
      .eng_rxc_commit      (eng_rxc_commit),
      .eng_rxc_trim_front  (eng_rxc_trim_front),
      .eng_rxc_len         (eng_rxc_len),
      .eng_rxc_seq         (eng_rxc_seq),
      .bld_txe_valid       (bld_txe_valid),
      .bld_txe_session     (bld_txe_session),
      .bld_txe_kind        (bld_txe_kind),
      .bld_txe_ctrl        (bld_txe_ctrl),
      .bld_txe_flags       (bld_txe_flags),
      .bld_txe_seq         (bld_txe_seq),
      .bld_txe_len         (bld_txe_len),
      .bld_txe_ack         (bld_txe_ack),
      .bld_txe_wnd         (bld_txe_wnd),
      .bld_txe_tsval       (bld_txe_tsval),
      .bld_txe_good        (bld_txe_good),
      .bld_txe_psum        (bld_txe_psum),
      .reg_req             (reg_req),
      .reg_we              (reg_we),
      .reg_addr            (reg_addr),
      .reg_wdata           (reg_wdata),
      .reg_wstrb           (reg_wstrb),
      .reg_sel_command     (reg_sel_command),
      .command_reg_ack     (command_reg_ack),
      .command_reg_rdata   (command_reg_rdata),
      .command_reg_err     (command_reg_err),
      .eng_stb_session     (eng_stb_session),
      .eng_tuple_session   (eng_tuple_session),
      .stb_tuple_peer_ip   (stb_tuple_peer_ip),
      .stb_tuple_peer_port (stb_tuple_peer_port),
      .stb_tuple_local_port(stb_tuple_local_port),
      .stb_eng_quota       (stb_eng_quota),
      .stb_eng_mss         (stb_eng_mss),
      .stb_eng_wscale      (stb_eng_wscale),
      .stb_eng_ts_offer    (stb_eng_ts_offer),
      .eng_sqa_session     (eng_sqa_session),
      .sqa_snd_nxt         (sqa_snd_nxt),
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
      .bld_eng_session     (bld_eng_session),
      .eng_rcv_nxt         (eng_rcv_nxt),
      .eng_rcv_wnd         (eng_rcv_wnd),
      .eng_ts_recent       (eng_ts_recent),
      .eng_ts_on           (eng_ts_on),
      .eng_snd_una         (eng_snd_una),
      .eng_state           (eng_state),
      .eng_iss             (eng_iss),
      .eng_mss             (eng_mss),
      .eng_fin_sent        (eng_fin_sent),
      .eng_snd_wscale_ok   (eng_snd_wscale_ok),
      .eng_rst_reply       (eng_rst_reply),
      .eng_rst_ack_form    (eng_rst_ack_form),
      .eng_rst_seq         (eng_rst_seq),
      .stb_status_session  (stb_status_session),
      .eng_st_state        (eng_st_state),
      .eng_st_snd_una      (eng_st_snd_una),
      .eng_st_rcv_nxt      (eng_st_rcv_nxt),
      .eng_st_snd_wnd      (eng_st_snd_wnd),
      .eng_st_cwnd         (eng_st_cwnd),
      .eng_st_srtt         (eng_st_srtt),
      .eng_st_rto          (eng_st_rto),
      .eng_rsp_valid       (eng_rsp_valid),
      .eng_rsp_session     (eng_rsp_session),
      .eng_rsp_peer_ip     (eng_rsp_peer_ip),
      .eng_rsp_peer_port   (eng_rsp_peer_port),
      .eng_rsp_local_port  (eng_rsp_local_port),
      .eng_rsp_seq         (eng_rsp_seq),
      .eng_rsp_ack         (eng_rsp_ack),
      .eng_rsp_flags       (eng_rsp_flags),
      .eng_rsp_len         (eng_rsp_len),
      .eng_cnt_cack_sent   (eng_cnt_cack_sent),
      .eng_cnt_cack_dropped(eng_cnt_cack_dropped),
      .ts_clock            (ts_clock)
  );

  // ENVIRONMENT: SESSION TABLE AND SEQUENCE ACCOUNTING
  logic [23:0] cfg_quota[S];
  logic [15:0] cfg_mss[S];
  logic [3:0] cfg_ws[S];
  logic cfg_ts[S];
  logic [31:0] snd_nxt[S];

  always @(posedge clk) begin
    stb_eng_quota    <= cfg_quota[eng_stb_session];
    stb_eng_mss      <= (cfg_mss[eng_stb_session] == 16'd0) ? 16'd536 : cfg_mss[eng_stb_session];
    stb_eng_wscale   <= cfg_ws[eng_stb_session];
    stb_eng_ts_offer <= cfg_ts[eng_stb_session];
  end

  assign sqa_snd_nxt = snd_nxt[eng_sqa_session];

  logic [31:0] tuple_peer_ip[S];
  logic [15:0] tuple_peer_port[S];
  logic [15:0] tuple_local_port[S];

  always @(posedge clk) begin
    stb_tuple_peer_ip    <= tuple_peer_ip[eng_tuple_session];
    stb_tuple_peer_port  <= tuple_peer_port[eng_tuple_session];
    stb_tuple_local_port <= tuple_local_port[eng_tuple_session];
  end

  // ISS REFERENCE
  // RFC 6528 section 3: ISS = M + F, with M the timer ticks since reset divided by four and F
  // the low word of SipHash-2-4 over local IP, local port, peer IP and peer port.
  `include "siphash_ref.svh"

  longint ref_ticks = 0;
  int tick_phase = 0;

  always @(posedge clk) begin
    if (rst) begin
      ref_ticks  <= 0;
      tick_phase <= 0;
    end else if (tick_phase + 1 >= cfg_tick_cycles) begin
      ref_ticks  <= ref_ticks + 1;
      tick_phase <= 0;
    end else begin
      tick_phase <= tick_phase + 1;
    end
  end

  function automatic longint iss_m_now();
    return ref_ticks / 4;
  endfunction

  function automatic bit [31:0] iss_f(int s);
    bit [7:0] key[16];
    bit [7:0] message[$];
    bit [95:0] tuple = {cfg_local_ip, tuple_local_port[s], tuple_peer_ip[s], tuple_peer_port[s]};
    for (int i = 0; i < 16; i++) key[i] = cfg_iss_key[8*i+:8];
    for (int i = 0; i < 12; i++) message.push_back(tuple[95-8*i-:8]);
    return siphash24(key, message) & 64'hffff_ffff;
  endfunction

  // MONITORS
  typedef struct {
    bit commit;
    int trim;
    int len;
    bit [31:0] seq;
    int handle;
  } rxc_t;

  rxc_t got_rxc[$];
  rxc_t exp_rxc[$];

  // Reset replies asked of the reply queue for segments of closed sessions
  typedef struct {
    int session;
    bit [31:0] peer_ip;
    bit [15:0] peer_port;
    bit [15:0] local_port;
    bit [31:0] seq;
    bit [31:0] ack;
    bit [7:0] flags;
    int len;
  } rsp_t;

  rsp_t got_rsp[$];
  rsp_t exp_rsp[$];
  int closed_replies = 0;
  int resets_seen[S];
  bit [31:0] last_una[S];
  bit [31:0] last_wnd[S];
  bit una_seen[S];
  bit [31:0] seen_iss[S];
  bit init_seen[S];
  int iss_hash_checks = 0;
  bit evt_seen[S];
  int evt_state[S];
  longint rxc_time[$];
  longint retx_rise[S];
  int errors = 0;
  int checks = 0;
  int commits = 0;
  int trims = 0;
  int drops = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (eng_rxc_valid) begin
        got_rxc.push_back('{eng_rxc_commit, eng_rxc_trim_front, eng_rxc_len, eng_rxc_seq,
                          eng_rxc_handle});
        rxc_time.push_back(cycle);
      end
      if (eng_reset_stb) resets_seen[eng_reset_session]++;
      if (eng_rsp_valid)
        got_rsp.push_back('{eng_rsp_session, eng_rsp_peer_ip, eng_rsp_peer_port,
                          eng_rsp_local_port, eng_rsp_seq, eng_rsp_ack, eng_rsp_flags,
                          eng_rsp_len});
      if (eng_evt_valid) begin
        evt_seen[eng_evt_session]  = 1;
        evt_state[eng_evt_session] = eng_evt_state;
      end
      if (eng_una_valid) begin
        last_una[eng_una_session] = eng_una;
        last_wnd[eng_una_session] = eng_wnd;
        una_seen[eng_una_session] = 1;
      end
      if (eng_snd_init_valid) begin
        snd_nxt[eng_una_session]  = eng_snd_init;
        seen_iss[eng_una_session] = eng_snd_init - 1;
        init_seen[eng_una_session] = 1;
      end
      if (eng_snd_bump_valid) snd_nxt[eng_snd_bump_session] = snd_nxt[eng_snd_bump_session] + 1;
      for (int s = 0; s < S; s++) if (eng_retx_req[s] && retx_rise[s] < 0) retx_rise[s] = cycle;
    end
  end

  // REFERENCE MODEL
  typedef struct {
    int state;
    bit passive;
    bit fin_want;
    bit fin_sent;
    bit [31:0] fin_seq;
    bit ts_on;
    bit ws_ok;
    int snd_ws;
    int rcv_ws;
    int mss;
    int smss;  // effective send MSS, the SMSS of RFC 5681
    bit [31:0] iss;
    bit iss_pending;
    bit [31:0] iss_f;  // F of the open
    longint iss_m_low;  // M when the ISS was asked for
    bit [31:0] rcv_nxt;
    bit [31:0] last_ack;
    bit [31:0] snd_una;
    bit [31:0] snd_wnd;
    bit [31:0] max_snd_wnd;
    bit [31:0] wl1;
    bit [31:0] wl2;
    bit [31:0] ts_recent;
    longint cwnd;
    longint ssthresh;
    longint acked_bytes;
    int rx_avail;
    bit [31:0] radv;  // right edge that the peer was shown
    int dupacks;
    bit recovery;
    bit delack;
    bit rto_on;
    bit persist;
    bit req_ack;
    bit req_syn;
    bit req_synack;
    bit req_rst;
    bit rst_reply;
    bit rst_ack_form;
    bit [31:0] rst_seq;
    bit req_probe;
    bit req_ka;
    bit retx;
    int resets;
  } model_t;

  model_t m[S];
  model_t empty_model;

  // CHALLENGE ACK LIMIT
  // The window count is exact while the interval is too long to end during the test. Otherwise
  // the tests keep the limit out of reach.
  int cack_window = 0;
  int cack_sent = 0;
  int cack_dropped = 0;

  function automatic bit model_challenge();
    if (cack_window < cfg_cack_limit) begin
      cack_window++;
      cack_sent++;
      return 1;
    end
    cack_dropped++;
    return 0;
  endfunction

  function automatic bit seq_lt(bit [31:0] a, bit [31:0] b);
    return $signed(a - b) < 0;
  endfunction
  function automatic bit seq_le(bit [31:0] a, bit [31:0] b);
    return $signed(a - b) <= 0;
  endfunction
  function automatic bit seq_gt(bit [31:0] a, bit [31:0] b);
    return $signed(a - b) > 0;
  endfunction

  // Receiver silly-window avoidance of RFC 9293 section 3.8.6.2.2 with Fr = 1/2: the right edge
  // R = RCV.NXT + available is shown once R - R.adv reaches min(quota / 2, offered MSS).
  function automatic bit syn_state(int s);
    return m[s].state == MST_STATE_SYN_SENT || m[s].state == MST_STATE_SYN_RCVD;
  endfunction

  function automatic longint sws_threshold(int s);
    longint half = cfg_quota[s] / 2;
    longint offer = (cfg_mss[s] == 0) ? 536 : cfg_mss[s];
    return (half < offer) ? half : offer;
  endfunction

  function automatic int rcv_scale(int s);
    return m[s].ws_ok ? m[s].rcv_ws : 0;
  endfunction

  function automatic bit [31:0] right_edge(int s);
    return m[s].rcv_nxt + m[s].rx_avail;
  endfunction

  function automatic bit window_opens(int s, bit [31:0] right);
    return $signed(right - m[s].radv) >= 0 && longint'(right - m[s].radv) >= sws_threshold(s);
  endfunction

  function automatic int wnd_field(int s);
    bit [31:0] shown;
    longint ahead;
    longint f;
    if (syn_state(s)) return (m[s].rx_avail > 65535) ? 65535 : m[s].rx_avail;
    shown = window_opens(s, right_edge(s)) ? right_edge(s) : m[s].radv;
    ahead = $signed(shown - m[s].rcv_nxt);
    if (ahead < 0) ahead = 0;
    f = ahead >> rcv_scale(s);
    return (f > 65535) ? 65535 : f;
  endfunction

  function automatic longint flight(int s);
    bit [31:0] f = snd_nxt[s] - m[s].snd_una;
    return f;
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // The session MSS limited to a 1,500-byte MTU, less the timestamp option, at least 0
  function automatic int effective_send_mss(int mss, bit ts_on);
    int limited = (mss > 1460) ? 1460 : mss;
    if (ts_on) limited -= 12;
    return (limited < 0) ? 0 : limited;
  endfunction

  function automatic longint initial_window(int mss);
    if (mss <= 1095) return 4 * mss;
    if (mss <= 2190) return 3 * mss;
    return 2 * mss;
  endfunction

  task automatic model_closed(int s);
    m[s].state = MST_STATE_CLOSED;
    m[s].fin_want = 0;
    m[s].req_rst = 0;
    m[s].req_ack = 0;
    m[s].req_syn = 0;
    m[s].req_synack = 0;
    m[s].req_probe = 0;
    m[s].req_ka = 0;
    m[s].retx = 0;
    m[s].rto_on = 0;
    m[s].delack = 0;
  endtask

  task automatic model_reset(int s);
    model_closed(s);
    m[s].resets++;
  endtask

  int rst_replies = 0;
  int old_acks = 0;
  int syn_data_commits = 0;
  int syn_fins = 0;
  int window_updates = 0;
  int kept_windows = 0;

  // RFC 9293 section 3.5.2: the reset answers with SEG.ACK, or with SEQ 0 and SEG.SEQ + SEG.LEN.
  task automatic model_rst_reply(int s, bit ackf, bit [31:0] ack, bit [31:0] seg_end);
    m[s].req_rst = 1;
    m[s].rst_reply = 1;
    m[s].rst_ack_form = !ackf;
    m[s].rst_seq = ackf ? ack : seg_end;
    rst_replies++;
  endtask

  task automatic model_send_window(int s, bit [31:0] wnd);
    m[s].snd_wnd = wnd;
    if (wnd > m[s].max_snd_wnd) m[s].max_snd_wnd = wnd;
  endtask

  task automatic model_negotiate(int s, bit mss_v, int mss, bit ws_v, int ws, bit ts_v,
                                 bit [31:0] tsval);
    int offer = (cfg_mss[s] == 0) ? 536 : cfg_mss[s];
    int peer = mss_v ? mss : 536;
    m[s].mss = (peer < offer) ? peer : offer;
    m[s].ws_ok = ws_v && cfg_ws[s] != 15;
    m[s].snd_ws = m[s].ws_ok ? ((ws > 14) ? 14 : ws) : 0;
    m[s].rcv_ws = m[s].ws_ok ? cfg_ws[s] : 0;
    m[s].ts_on = ts_v && cfg_ts[s];
    m[s].ts_recent = m[s].ts_on ? tsval : 0;
    m[s].smss = effective_send_mss(m[s].mss, m[s].ts_on);
    m[s].cwnd = initial_window(m[s].smss);
  endtask

  task automatic model_rx(int s, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags, int wnd, int len,
                          bit mss_v, int mss, bit ws_v, int ws, bit ts_v, bit [31:0] tsval,
                          int handle);
    bit syn = flags[MST_TCP_SYN], ackf = flags[MST_TCP_ACK];
    bit rstf = flags[MST_TCP_RST], fin = flags[MST_TCP_FIN];
    rxc_t d = '{0, 0, 0, 0, handle};
    int seglen = len + syn + fin;
    bit acceptable;
    bit ok = 0;
    bit [31:0] old_una;
    int back, rem, keep;
    bit ack_now = 0;
    bit [31:0] wnd_bytes = wnd << m[s].snd_ws;
    case (m[s].state)
      // A segment of a session that closed while its summary waited is answered as one without a
      // connection, from the session's tuple. A segment with RST is not answered.
      MST_STATE_CLOSED:
      if (!rstf) begin
        exp_rsp.push_back('{s, tuple_peer_ip[s], tuple_peer_port[s], tuple_local_port[s], seq, ack,
                          flags, len});
        closed_replies++;
      end
      MST_STATE_LISTEN:
      if (rstf) begin
      end else if (ackf) begin
        model_rst_reply(s, ackf, ack, seq + seglen);
      end else if (syn) begin
        model_negotiate(s, mss_v, mss, ws_v, ws, ts_v, tsval);
        m[s].rcv_nxt = seq + 1;
        m[s].last_ack = seq + 1;
        m[s].radv = seq + 1;
        m[s].state = MST_STATE_SYN_RCVD;
        m[s].req_synack = 1;
        m[s].iss_pending = 1;
        m[s].iss_m_low = iss_m_now();
        init_seen[s] = 0;
      end
      MST_STATE_SYN_SENT: begin
        if (ackf && !(seq_gt(ack, m[s].iss) && seq_le(ack, snd_nxt[s]))) begin
          if (!rstf) model_rst_reply(s, ackf, ack, seq + seglen);
        end else if (rstf) begin
          if (ackf) model_reset(s);
        end else if (syn) begin
          model_negotiate(s, mss_v, mss, ws_v, ws, ts_v, tsval);
          m[s].rcv_nxt = seq + 1;
          // the edge of our SYN was kept relative to an RCV.NXT of 0
          m[s].radv = seq + 1 + m[s].radv;
          m[s].req_syn = 0;
          m[s].rto_on  = 0;
          if (ackf) begin
            m[s].snd_una = ack;
            model_send_window(s, wnd);
            m[s].wl1 = seq;
            m[s].wl2 = ack;
            m[s].state = MST_STATE_ESTABLISHED;
            ack_now = 1;
            // data on the SYN-ACK is taken from IRS + 1, cut to the space left
            keep = (len > m[s].rx_avail) ? m[s].rx_avail : len;
            if (keep > 0) begin
              d = '{1, 0, keep, seq + 1, handle};
              m[s].rcv_nxt += keep;
              m[s].rx_avail -= keep;
              syn_data_commits++;
            end
            // RFC 9293 section 3.10.7.3 goes on to the text and FIN steps of ESTABLISHED, so a
            // FIN behind the whole payload is taken.
            if (fin && keep == len) begin
              m[s].rcv_nxt += 1;
              m[s].state = MST_STATE_CLOSE_WAIT;
              syn_fins++;
            end
          end else begin
            m[s].state = MST_STATE_SYN_RCVD;
            m[s].req_synack = 1;
          end
        end
      end
      default: begin
        if (seglen == 0)
          acceptable = (m[s].rx_avail == 0) ? (seq == m[s].rcv_nxt) :
              (seq - m[s].rcv_nxt) < m[s].rx_avail;
        else
          acceptable = (m[s].rx_avail != 0) && (((seq - m[s].rcv_nxt) < m[s].rx_avail) ||
                                               ((seq + seglen - 1 - m[s].rcv_nxt) < m[s].rx_avail));
        if (rstf) begin
          if (seq == m[s].rcv_nxt) begin
            if (m[s].state == MST_STATE_SYN_RCVD && m[s].passive) begin
              m[s].state = MST_STATE_LISTEN;
              m[s].req_synack = 0;
              m[s].req_ack = 0;
              m[s].req_rst = 0;
              m[s].rto_on = 0;
              m[s].resets++;
            end else model_reset(s);
          end else if ((seq - m[s].rcv_nxt) < m[s].rx_avail) ack_now = model_challenge();
        end else if (syn) begin
          // RFC 9293 section 3.10.7.4, and RFC 5961 section 4 for every other SYN
          if (m[s].state == MST_STATE_SYN_RCVD && m[s].passive) begin
            if (acceptable && !(m[s].ts_on && ts_v && seq_lt(tsval, m[s].ts_recent))) begin
              m[s].state = MST_STATE_LISTEN;
              m[s].req_synack = 0;
              m[s].req_ack = 0;
              m[s].req_rst = 0;
              m[s].rto_on = 0;
              m[s].resets++;
            end else ack_now = 1;
          end else ack_now = model_challenge();
        end else if (m[s].ts_on && ts_v && seq_lt(tsval, m[s].ts_recent)) begin
          ack_now = 1;
        end else if (!acceptable) begin
          ack_now = 1;
        end else if (ackf) begin
          old_una = m[s].snd_una;
          if (m[s].state == MST_STATE_SYN_RCVD) begin
            if (seq_gt(ack, m[s].snd_una) && seq_le(ack, snd_nxt[s])) begin
              m[s].state = MST_STATE_ESTABLISHED;
              m[s].snd_una = ack;
              model_send_window(s, wnd_bytes);
              m[s].wl1 = seq;
              m[s].wl2 = ack;
              m[s].req_synack = 0;
              m[s].rto_on = 0;
              ok = 1;
            end else begin
              model_rst_reply(s, ackf, ack, seq + seglen);
            end
          end else if (seq_lt(ack, m[s].snd_una - m[s].max_snd_wnd)) begin
            old_acks++;
            ack_now = model_challenge();
          end else if (seq_gt(ack, snd_nxt[s])) begin
            ack_now = 1;
          end else begin
            ok = 1;
            if (seq_gt(ack, m[s].snd_una)) begin
              bit [31:0] acked32 = ack - m[s].snd_una;
              longint acked = acked32;
              m[s].snd_una = ack;
              m[s].dupacks = 0;
              if (m[s].recovery) begin
                m[s].cwnd = m[s].ssthresh;
                m[s].recovery = 0;
                m[s].acked_bytes = 0;
              end else if (m[s].cwnd < m[s].ssthresh) begin
                m[s].cwnd += (acked < m[s].smss) ? acked : m[s].smss;
              end else if (m[s].acked_bytes + acked >= m[s].cwnd) begin
                m[s].cwnd += m[s].smss;
                m[s].acked_bytes = 0;
              end else m[s].acked_bytes += acked;
              if (ack == snd_nxt[s]) begin
                m[s].retx   = 0;
                m[s].rto_on = 0;
              end else begin
                m[s].rto_on  = 1;
                m[s].persist = 0;
              end
            end else if (ack == m[s].snd_una && len == 0 && !syn && !fin &&
                         wnd_bytes == m[s].snd_wnd && snd_nxt[s] != m[s].snd_una) begin
              if (m[s].dupacks == 2) begin
                m[s].dupacks = 3;
                m[s].ssthresh = max2(flight(s) / 2, 2 * m[s].smss);
                m[s].cwnd = m[s].ssthresh + 3 * m[s].smss;
                m[s].recovery = 1;
                m[s].retx = 1;
              end else if (m[s].dupacks == 3) m[s].cwnd += m[s].smss;
              else m[s].dupacks++;
            end
            if (!seq_lt(
                    ack, old_una
                ) && (seq_lt(
                    m[s].wl1, seq
                ) || (m[s].wl1 == seq && seq_le(
                    m[s].wl2, ack
                )))) begin
              model_send_window(s, wnd_bytes);
              m[s].wl1 = seq;
              m[s].wl2 = ack;
              if (m[s].persist && wnd_bytes != 0) begin
                m[s].persist = 0;
                m[s].rto_on  = 0;
              end
            end
            if (m[s].fin_sent && seq_gt(ack, m[s].fin_seq)) begin
              m[s].rto_on = 0;
              case (m[s].state)
                MST_STATE_FIN_WAIT_1: m[s].state = MST_STATE_FIN_WAIT_2;
                MST_STATE_CLOSING: m[s].state = MST_STATE_TIME_WAIT;
                MST_STATE_LAST_ACK: begin
                  model_closed(s);
                  ok = 0;
                end
                default: ;
              endcase
            end
          end
          if (ok) begin
            if (m[s].ts_on && ts_v && seq_le(seq, m[s].last_ack)) m[s].ts_recent = tsval;
            if (m[s].state inside {MST_STATE_ESTABLISHED, MST_STATE_FIN_WAIT_1,
                                   MST_STATE_FIN_WAIT_2}) begin
              back = m[s].rcv_nxt - seq;
              rem  = 0;
              keep = 0;
              if (len > 0) begin
                if (seq_gt(seq, m[s].rcv_nxt) || back >= len) begin
                  ack_now = 1;
                end else begin
                  rem  = len - back;
                  keep = (rem > m[s].rx_avail) ? m[s].rx_avail : rem;
                  d    = '{keep > 0, back, keep, m[s].rcv_nxt, handle};
                  m[s].rcv_nxt += keep;
                  m[s].rx_avail -= keep;
                  if (keep != rem || m[s].delack) ack_now = 1;
                  else m[s].delack = 1;
                end
              end
              if (fin) begin
                ack_now = 1;
                if (!seq_gt(seq, m[s].rcv_nxt - keep) && back <= len && keep == rem) begin
                  m[s].rcv_nxt += 1;
                  case (m[s].state)
                    MST_STATE_ESTABLISHED: m[s].state = MST_STATE_CLOSE_WAIT;
                    MST_STATE_FIN_WAIT_1: m[s].state = MST_STATE_CLOSING;
                    default: m[s].state = MST_STATE_TIME_WAIT;
                  endcase
                end
              end
            end
            if (m[s].state == MST_STATE_TIME_WAIT) m[s].rto_on = 0;
          end
        end
      end
    endcase
    if (ack_now) begin
      m[s].req_ack = 1;
      m[s].delack  = 0;
    end
    exp_rxc.push_back(d);
  endtask

  task automatic model_tx(int s, int kind, int ctrl, bit [7:0] flags, bit [31:0] seq, int len,
                          bit [31:0] ack, int wnd, bit good);
    if (kind == MST_TXE_BLOCKED) begin
      if (!m[s].rto_on && snd_nxt[s] == m[s].snd_una) begin
        m[s].rto_on  = 1;
        m[s].persist = 1;
      end
      return;
    end
    if (!good) return;
    if (flags[MST_TCP_ACK] && !(kind == MST_TXE_CTRL && ctrl == MST_CTRL_RST)) begin
      bit [31:0] shown;
      m[s].last_ack = ack;
      if (ack == m[s].rcv_nxt && wnd >= wnd_field(s)) begin
        m[s].req_ack = 0;
        m[s].delack  = 0;
      end
      shown = ack + (longint'(wnd) << ((flags[MST_TCP_SYN] || syn_state(s)) ? 0 : rcv_scale(s)));
      if (seq_gt(shown, m[s].radv)) m[s].radv = shown;
    end else if (kind == MST_TXE_CTRL && ctrl == MST_CTRL_SYN && m[s].state == MST_STATE_SYN_SENT)
      m[s].radv = wnd;
    case (kind)
      MST_TXE_ORDER, MST_TXE_HOST:
      if (!m[s].rto_on || m[s].persist) begin
        m[s].rto_on  = 1;
        m[s].persist = 0;
      end
      MST_TXE_RETX: begin
        m[s].retx   = 0;
        m[s].rto_on = 1;
      end
      MST_TXE_CTRL: begin
        case (ctrl)
          MST_CTRL_SYN: m[s].req_syn = 0;
          MST_CTRL_SYNACK: m[s].req_synack = 0;
          MST_CTRL_RST: m[s].req_rst = 0;
          MST_CTRL_PROBE: m[s].req_probe = 0;
          MST_CTRL_KEEPALIVE: m[s].req_ka = 0;
          MST_CTRL_FIN: begin
            m[s].fin_want = 0;
            if (!m[s].fin_sent) begin
              m[s].fin_sent = 1;
              m[s].fin_seq  = seq;
            end
          end
          default: ;
        endcase
        if (ctrl inside {MST_CTRL_SYN, MST_CTRL_SYNACK, MST_CTRL_FIN}) m[s].rto_on = 1;
      end
      default: ;
    endcase
  endtask

  task automatic model_cmd(int s, int code, bit [31:0] arg, bit iss_valid, output bit err);
    int old;
    bit opened_before;
    err = 0;
    case (code)
      MST_CMD_OPEN, MST_CMD_LISTEN:
      if (m[s].state != MST_STATE_CLOSED) err = 1;
      else begin
        int resets = m[s].resets;
        m[s] = empty_model;
        m[s].resets = resets;
        m[s].rx_avail = cfg_quota[s];
        m[s].mss = 536;
        m[s].smss = 536;
        m[s].ssthresh = 32'hffff_ffff;
        if (code == MST_CMD_OPEN) begin
          m[s].state   = MST_STATE_SYN_SENT;
          m[s].req_syn = 1;
          if (iss_valid) m[s].iss = arg;
          else begin
            m[s].iss_pending = 1;
            m[s].iss_f = iss_f(s);
            m[s].iss_m_low = iss_m_now();
            init_seen[s] = 0;
          end
          m[s].snd_una = m[s].iss;
        end else begin
          m[s].state   = MST_STATE_LISTEN;
          m[s].passive = 1;
          m[s].iss_f   = iss_f(s);
        end
      end
      MST_CMD_CLOSE:
      case (m[s].state)
        MST_STATE_LISTEN, MST_STATE_SYN_SENT: model_closed(s);
        MST_STATE_SYN_RCVD, MST_STATE_ESTABLISHED: begin
          m[s].state = MST_STATE_FIN_WAIT_1;
          m[s].fin_want = 1;
        end
        MST_STATE_CLOSE_WAIT: begin
          m[s].state = MST_STATE_LAST_ACK;
          m[s].fin_want = 1;
        end
        default: err = 1;
      endcase
      MST_CMD_ABORT:
      if (m[s].state != MST_STATE_CLOSED) begin
        bit send_rst = m[s].state inside {MST_STATE_SYN_RCVD, MST_STATE_ESTABLISHED,
                                          MST_STATE_FIN_WAIT_1, MST_STATE_FIN_WAIT_2,
                                          MST_STATE_CLOSE_WAIT};
        model_reset(s);
        m[s].req_rst   = send_rst;
        m[s].rst_reply = 0;
      end
      MST_CMD_CREDIT: begin
        opened_before = window_opens(s, right_edge(s));
        old = m[s].rx_avail;
        m[s].rx_avail = (old + arg[23:0] > cfg_quota[s]) ? cfg_quota[s] : old + arg[23:0];
        if (!opened_before && window_opens(s, right_edge(s)) &&
            m[s].state inside {MST_STATE_ESTABLISHED, MST_STATE_FIN_WAIT_1,
                               MST_STATE_FIN_WAIT_2}) begin
          m[s].req_ack = 1;
          m[s].delack  = 0;
          window_updates++;
        end
      end
      default: err = 1;
    endcase
  endtask

  // WINDOW SEEN BY THE BUILDER
  // While a session is watched, every cycle's RCV.NXT and window field on the view port must be
  // a pair that the model held after some event since the last check, never a mix of two.
  int watch_session = -1;
  bit [47:0] watch_pairs[$];
  int watch_samples = 0;

  task automatic watch_note(int s);
    if (s == watch_session) watch_pairs.push_back({m[s].rcv_nxt, 16'(wnd_field(s))});
  endtask

  always @(negedge clk) begin
    if (!rst && watch_session >= 0 && bld_eng_session == watch_session &&
        m[watch_session].state != MST_STATE_CLOSED && watch_pairs.size() > 0) begin
      bit found;
      found = 0;
      foreach (watch_pairs[i]) if (watch_pairs[i] == {eng_rcv_nxt, eng_rcv_wnd}) found = 1;
      watch_samples++;
      if (!found) begin
        errors++;
        $error("view port shows RCV.NXT 0x%0h with window %0d, a pair the model never held",
               eng_rcv_nxt, eng_rcv_wnd);
      end
    end
  end

  // DRIVERS
  int handle_count = 0;

  // The offer tasks model and drive one request without waiting for a clock edge. A loop
  // of back-to-back requests offers each one and drops the valid once after the loop,
  // because of two writes to it in one time step from a loop Verilator keeps the first.
  task automatic offer_seg(int s, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags, int wnd, int len,
                           bit mss_v = 0, int mss = 0, bit ws_v = 0, int ws = 0, bit ts_v = 0,
                           bit [31:0] tsval = 0);
    handle_count = (handle_count + 1) % 64;
    model_rx(s, seq, ack, flags, wnd, len, mss_v, mss, ws_v, ws, ts_v, tsval, handle_count);
    watch_note(s);
    prs_sum_valid     <= 1'b1;
    prs_sum_session   <= s;
    prs_sum_seq       <= seq;
    prs_sum_ack       <= ack;
    prs_sum_flags     <= flags;
    prs_sum_wnd       <= wnd;
    prs_sum_len       <= len;
    prs_sum_mss_valid <= mss_v;
    prs_sum_mss       <= mss;
    prs_sum_ws_valid  <= ws_v;
    prs_sum_ws        <= ws;
    prs_sum_ts_valid  <= ts_v;
    prs_sum_tsval     <= tsval;
    prs_sum_tsecr     <= 0;
    prs_sum_handle    <= handle_count;
  endtask

  // Waits for the edge that takes the summary on offer. A valid found low there means that a
  // drop and a new offer in one time step lost the offer, which Verilator does in a loop.
  task automatic take_seg();
    @(posedge clk);
    while (!prs_sum_ready) @(posedge clk);
    expect_eq("summary valid at the edge that takes it", prs_sum_valid, 1);
  endtask

  task automatic drive_seg(int s, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags, int wnd, int len,
                           bit mss_v = 0, int mss = 0, bit ws_v = 0, int ws = 0, bit ts_v = 0,
                           bit [31:0] tsval = 0);
    offer_seg(s, seq, ack, flags, wnd, len, mss_v, mss, ws_v, ws, ts_v, tsval);
    take_seg();
    prs_sum_valid <= 1'b0;
  endtask

  localparam bit [31:0] CURRENT = 32'hdead_beef;

  task automatic offer_txe(int s, int kind, int ctrl, bit [31:0] seq, int len, bit good = 1,
                           bit [31:0] ack = CURRENT, int wnd = -1, bit [7:0] flags = 8'h10);
    if (ack == CURRENT) ack = m[s].rcv_nxt;
    if (wnd < 0) wnd = wnd_field(s);
    if (good && (kind == MST_TXE_ORDER || kind == MST_TXE_HOST)) snd_nxt[s] += len;
    model_tx(s, kind, ctrl, flags, seq, len, ack, wnd, good);
    watch_note(s);
    bld_txe_valid   <= 1'b1;
    bld_txe_session <= s;
    bld_txe_kind    <= kind;
    bld_txe_ctrl    <= ctrl;
    bld_txe_flags   <= flags;
    bld_txe_seq     <= seq;
    bld_txe_len     <= len;
    bld_txe_ack     <= ack;
    bld_txe_wnd     <= wnd;
    bld_txe_tsval   <= 0;
    bld_txe_good    <= good;
    bld_txe_psum    <= 0;
  endtask

  // Host segments on back-to-back edges, with the valid dropped once after the last
  task automatic offer_host_segments(int s, int count, int len);
    for (int i = 0; i < count; i++) begin
      offer_txe(s, MST_TXE_HOST, 0, snd_nxt[s], len);
      @(posedge clk);
    end
    bld_txe_valid <= 1'b0;
  endtask

  task automatic drive_txe(int s, int kind, int ctrl, bit [31:0] seq, int len, bit good = 1,
                           bit [31:0] ack = CURRENT, int wnd = -1, bit [7:0] flags = 8'h10);
    offer_txe(s, kind, ctrl, seq, len, good, ack, wnd, flags);
    @(posedge clk);
    expect_eq("transmit event valid at the edge that takes it", bld_txe_valid, 1);
    bld_txe_valid <= 1'b0;
  endtask

  task automatic reg_access(bit we, int offset, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit err);
    int wait_cycles = 0;
    reg_req         <= 1'b1;
    reg_we          <= we;
    reg_addr        <= MST_REG_COMMAND + offset;
    reg_wdata       <= wdata;
    reg_wstrb       <= 4'hf;
    reg_sel_command <= 1'b1;
    @(posedge clk);
    reg_req         <= 1'b0;
    reg_sel_command <= 1'b0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 200) $fatal(1, "command register never answered");
    end while (!command_reg_ack);
    rdata = command_reg_rdata;
    err   = command_reg_err;
  endtask

  task automatic host_cmd(int s, int code, bit [31:0] arg = 0, bit iss_valid = 0);
    bit [31:0] rdata;
    bit err, exp_err;
    model_cmd(s, code, arg, iss_valid, exp_err);
    watch_note(s);
    reg_access(1, 4, arg, rdata, err);
    reg_access(1, 0, code | (s << 8) | (iss_valid << 16), rdata, err);
    expect_eq("command error", err, exp_err);
  endtask

  // CHECKS
  task automatic expect_eq(string what, logic [63:0] got, logic [63:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      $error("%s: got %0d (0x%0h), expected %0d (0x%0h)", what, got, got, exp, exp);
    end
  endtask

  task automatic settle(int n = 12);
    repeat (n) @(posedge clk);
  endtask

  task automatic check_decisions();
    while (got_rxc.size() > 0 && exp_rxc.size() > 0) begin
      rxc_t g = got_rxc.pop_front();
      rxc_t e = exp_rxc.pop_front();
      expect_eq("rxc handle", g.handle, e.handle);
      expect_eq("rxc commit", g.commit, e.commit);
      if (g.commit) commits++;
      else drops++;
      if (g.commit && g.trim != 0) trims++;
      if (e.commit) begin
        expect_eq("rxc trim", g.trim, e.trim);
        expect_eq("rxc len", g.len, e.len);
        expect_eq("rxc seq", g.seq, e.seq);
      end
    end
    expect_eq("decisions outstanding", got_rxc.size() + exp_rxc.size(), 0);
  endtask

  task automatic check_replies();
    while (got_rsp.size() > 0 && exp_rsp.size() > 0) begin
      rsp_t g = got_rsp.pop_front();
      rsp_t e = exp_rsp.pop_front();
      expect_eq("reply session", g.session, e.session);
      expect_eq("reply peer IP", g.peer_ip, e.peer_ip);
      expect_eq("reply peer port", g.peer_port, e.peer_port);
      expect_eq("reply local port", g.local_port, e.local_port);
      expect_eq("reply SEG.SEQ", g.seq, e.seq);
      expect_eq("reply SEG.ACK", g.ack, e.ack);
      expect_eq("reply flags", g.flags, e.flags);
      expect_eq("reply SEG.LEN", g.len, e.len);
    end
    expect_eq("replies outstanding", got_rsp.size() + exp_rsp.size(), 0);
  endtask

  task automatic check_session(int s, string where);
    settle();
    check_replies();
    if (m[s].iss_pending) begin
      bit [31:0] m_part = seen_iss[s] - m[s].iss_f;
      checks++;
      iss_hash_checks++;
      if (!init_seen[s] || m_part < m[s].iss_m_low[31:0] || m_part > iss_m_now()) begin
        errors++;
        $error("%s: session %0d ISS 0x%0h, expected F 0x%0h plus M in [%0d, %0d]%s", where, s,
               seen_iss[s], m[s].iss_f, m[s].iss_m_low, iss_m_now(), init_seen[s] ? "" :
               " (no ISS seen)");
      end
      m[s].iss = seen_iss[s];
      m[s].snd_una = seen_iss[s];
      m[s].iss_pending = 0;
    end
    check_decisions();
    @(negedge clk);
    bld_eng_session = s;
    @(negedge clk);
    if (s == watch_session) begin
      watch_pairs.delete();
      watch_note(s);
    end
    $display("[%0d] %s: session %0d state %0d", cycle, where, s, eng_state);
    expect_eq({where, " state"}, eng_state, m[s].state);
    expect_eq({where, " closed flag"}, eng_closed[s], m[s].state == MST_STATE_CLOSED);
    expect_eq({where, " sendable"}, eng_sendable[s],
              m[s].state inside {MST_STATE_ESTABLISHED, MST_STATE_CLOSE_WAIT});
    expect_eq({where, " data ok"}, eng_data_ok[s],
              !m[s].fin_sent && m[s].state inside {MST_STATE_ESTABLISHED, MST_STATE_CLOSE_WAIT,
              MST_STATE_FIN_WAIT_1, MST_STATE_CLOSING, MST_STATE_LAST_ACK});
    expect_eq({where, " resets"}, resets_seen[s], m[s].resets);
    if (evt_seen[s]) expect_eq({where, " last state event"}, evt_state[s], m[s].state);
    expect_eq({where, " RST request"}, eng_ctrl_req[s*8+MST_CTRL_RST], m[s].req_rst);
    if (m[s].req_rst) begin
      expect_eq({where, " RST reply"}, eng_rst_reply, m[s].rst_reply);
      if (m[s].rst_reply) begin
        expect_eq({where, " RST ACK form"}, eng_rst_ack_form, m[s].rst_ack_form);
        expect_eq({where, " RST sequence"}, eng_rst_seq, m[s].rst_seq);
      end
    end
    if (m[s].state != MST_STATE_CLOSED) begin
      expect_eq({where, " rcv_nxt"}, eng_rcv_nxt, m[s].rcv_nxt);
      expect_eq({where, " snd_una"}, eng_snd_una, m[s].snd_una);
      expect_eq({where, " iss"}, eng_iss, m[s].iss);
      expect_eq({where, " window"}, eng_rcv_wnd, wnd_field(s));
      expect_eq({where, " mss"}, eng_mss, m[s].mss);
      expect_eq({where, " ts_on"}, eng_ts_on, m[s].ts_on);
      expect_eq({where, " wscale ok"}, eng_snd_wscale_ok, m[s].ws_ok);
      expect_eq({where, " FIN sent"}, eng_fin_sent, m[s].fin_sent);
      if (m[s].ts_on) expect_eq({where, " ts_recent"}, eng_ts_recent, m[s].ts_recent);
      expect_eq({where, " ACK request"}, eng_ctrl_req[s*8+MST_CTRL_ACK], m[s].req_ack);
      expect_eq({where, " SYN request"}, eng_ctrl_req[s*8+MST_CTRL_SYN], m[s].req_syn);
      expect_eq({where, " SYN-ACK request"}, eng_ctrl_req[s*8+MST_CTRL_SYNACK], m[s].req_synack);
      expect_eq({where, " FIN request"}, eng_ctrl_req[s*8+MST_CTRL_FIN],
                m[s].fin_want && !ord_busy[s] && !rtb_host_pending[s]);
      expect_eq({where, " probe request"}, eng_ctrl_req[s*8+MST_CTRL_PROBE], m[s].req_probe);
      expect_eq({where, " keepalive request"}, eng_ctrl_req[s*8+MST_CTRL_KEEPALIVE], m[s].req_ka);
      expect_eq({where, " retransmit request"}, eng_retx_req[s], m[s].retx);
      if (una_seen[s] && m[s].state >= MST_STATE_ESTABLISHED) begin
        expect_eq({where, " eng_una"}, last_una[s], m[s].snd_una);
        expect_eq({where, " eng_wnd"}, last_wnd[s],
                  (m[s].snd_wnd < m[s].cwnd) ? m[s].snd_wnd : m[s].cwnd);
      end
      stb_status_session = s;
      @(negedge clk);
      expect_eq({where, " status state"}, eng_st_state, m[s].state);
      expect_eq({where, " status snd_wnd"}, eng_st_snd_wnd, m[s].snd_wnd);
      expect_eq({where, " status cwnd"}, eng_st_cwnd, m[s].cwnd);
      checks++;
      if (eng_st_rto < RTO_INIT || eng_st_rto > RTO_MAX) begin
        errors++;
        $error("%s: status RTO %0d outside [%0d, %0d]", where, eng_st_rto, RTO_INIT, RTO_MAX);
      end
    end else begin
      expect_eq({where, " requests of a closed session"},
                eng_ctrl_req[s*8+:8] & ~(8'd1 << MST_CTRL_RST), 0);
    end
  endtask

  // Waits for a request bit and checks that it rose inside [low, high] cycles.
  task automatic wait_request(int s, int kind, longint low, longint high, string what);
    longint start = cycle;
    while (!(kind < 0 ? eng_retx_req[s] : eng_ctrl_req[s*8+kind])) begin
      @(posedge clk);
      if (cycle - start > high) break;
    end
    checks++;
    if (cycle - start < low || cycle - start > high) begin
      errors++;
      $error("%s rose after %0d cycles, expected %0d to %0d", what, cycle - start, low, high);
    end
  endtask

  // SCENARIO HELPERS
  localparam bit [7:0] F_ACK = 8'h10;
  localparam bit [7:0] F_SYN = 8'h02;
  localparam bit [7:0] F_RST = 8'h04;
  localparam bit [7:0] F_FIN = 8'h01;

  bit [31:0] peer_seq[S];  // next sequence number of the peer

  task automatic establish_active(int s, bit [31:0] iss, bit [31:0] peer_isn, int peer_ws = 15,
                                  bit peer_ts = 0, int peer_wnd = 16'hffff, int peer_mss = 1400);
    host_cmd(s, MST_CMD_OPEN, iss, 1);
    check_session(s, "open");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, iss, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, peer_isn, iss + 1, F_SYN | F_ACK, peer_wnd, 0, 1, peer_mss, peer_ws != 15, peer_ws,
              peer_ts, 32'd1000);
    check_session(s, "established");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    peer_seq[s] = peer_isn + 1;
    check_session(s, "ack of syn-ack");
  endtask

  // SCENARIOS
  task automatic test_active_open_and_data();
    int s = 1;
    bit [31:0] iss = 32'hffff_ff00;
    bit [31:0] una;
    cfg_ws[s] = 7;
    cfg_ts[s] = 1;
    establish_active(s, iss, 32'hffff_fff0, 5, 1);

    // Two in-order segments: the first arms the delayed ACK, the second asks for one.
    drive_seg(s, peer_seq[s], iss + 1, F_ACK, 100, 8, .ts_v(1), .tsval(1001));
    peer_seq[s] += 8;
    check_session(s, "first segment, receive wraps");
    drive_seg(s, peer_seq[s], iss + 1, F_ACK, 100, 300, .ts_v(1), .tsval(1002));
    peer_seq[s] += 300;
    check_session(s, "second segment");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    check_session(s, "ACK sent");

    // Overlap with data already received
    drive_seg(s, peer_seq[s] - 50, iss + 1, F_ACK, 100, 120, .ts_v(1), .tsval(1003));
    peer_seq[s] += 70;
    check_session(s, "overlapping segment trimmed");

    // Send data across the send-side wrap and take its acknowledgements
    una = iss + 1;
    for (int i = 0; i < 4; i++) begin
      offer_txe(s, MST_TXE_ORDER, 0, snd_nxt[s], 100);
      @(posedge clk);
    end
    bld_txe_valid <= 1'b0;
    check_session(s, "orders sent");
    drive_seg(s, peer_seq[s], una + 200, F_ACK, 300, 0, .ts_v(1), .tsval(1004));
    check_session(s, "half acknowledged");
    drive_seg(s, peer_seq[s], una + 400, F_ACK, 300, 0, .ts_v(1), .tsval(1005));
    check_session(s, "all acknowledged across the wrap");
    checks++;
    if (eng_st_srtt == 0) begin
      errors++;
      $error("no RTT sample after the acknowledged orders");
    end

    // Out-of-order segment: dropped with an immediate duplicate ACK
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    drive_seg(s, peer_seq[s] + 500, una + 400, F_ACK, 300, 100, .ts_v(1), .tsval(1006));
    check_session(s, "out-of-order segment");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);

    // PAWS: an older TSval is refused
    drive_seg(s, peer_seq[s], una + 400, F_ACK, 300, 40, .ts_v(1), .tsval(900));
    check_session(s, "PAWS reject");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);

    // Segment beyond the window is cut at the right edge
    drive_seg(s, peer_seq[s], una + 400, F_ACK, 300, 1400, .ts_v(1), .tsval(1007));
    peer_seq[s] += m[s].rcv_nxt - peer_seq[s];
    check_session(s, "segment trimmed at the window edge");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    host_cmd(s, MST_CMD_CREDIT, 5000);
    check_session(s, "credit returned");
  endtask

  task automatic test_pending_ack(int s);
    // An aborted frame and a frame with an older ACK leave the request set.
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 300, 10);
    peer_seq[s] += 10;
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 300, 10);
    peer_seq[s] += 10;
    check_session(s, "ACK pending");
    drive_txe(s, MST_TXE_ORDER, 0, snd_nxt[s], 0, 0);
    check_session(s, "aborted frame leaves the ACK pending");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0, 1, m[s].rcv_nxt - 10);
    check_session(s, "stale ACK leaves the ACK pending");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0, 1, m[s].rcv_nxt, 0);
    check_session(s, "short window leaves the ACK pending");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    check_session(s, "covering frame clears it");
  endtask

  task automatic test_fast_retransmit(int s);
    bit [31:0] una = m[s].snd_una;
    offer_host_segments(s, 6, 500);
    check_session(s, "six segments in flight");
    for (int i = 0; i < 3; i++) begin
      drive_seg(s, peer_seq[s], una, F_ACK, m[s].snd_wnd >> m[s].snd_ws, 0);
      check_session(s, $sformatf("duplicate ACK %0d", i + 1));
    end
    drive_seg(s, peer_seq[s], una, F_ACK, m[s].snd_wnd >> m[s].snd_ws, 0);
    check_session(s, "fourth duplicate inflates cwnd");
    drive_txe(s, MST_TXE_RETX, 0, una, 500);
    check_session(s, "retransmission sent");
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, m[s].snd_wnd >> m[s].snd_ws, 0);
    check_session(s, "recovery ends");
  endtask

  task automatic test_rto(int s);
    longint rto = RTO_INIT * TICK;
    retx_rise[s] = -1;
    drive_txe(s, MST_TXE_HOST, 0, snd_nxt[s], 200);
    check_session(s, "segment in flight");
    wait_request(s, -1, rto - 40, rto + 80 + 64, "first retransmission request");
    m[s].retx = 1;
    m[s].ssthresh = max2(flight(s) / 2, 2 * m[s].smss);
    m[s].cwnd = m[s].smss;
    m[s].recovery = 0;
    m[s].dupacks = 0;
    m[s].acked_bytes = 0;
    check_session(s, "RTO fired");
    drive_txe(s, MST_TXE_RETX, 0, m[s].snd_una, 200);
    check_session(s, "retransmitted");
    wait_request(s, -1, 2 * rto - 80, 2 * rto + 80 + 64, "backed-off retransmission request");
    m[s].retx = 1;
    m[s].ssthresh = max2(flight(s) / 2, 2 * m[s].smss);
    check_session(s, "second RTO with backoff");
    drive_txe(s, MST_TXE_RETX, 0, m[s].snd_una, 200);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, m[s].snd_wnd >> m[s].snd_ws, 0);
    check_session(s, "acknowledged after RTO");
  endtask

  // An ACK that arms the RTO right after the connection's first sample takes the initial RTO,
  // not the estimate that the previous connection left in the session.
  task automatic test_first_sample_rto(int s);
    longint rto = RTO_INIT * TICK;
    bit [31:0] una;
    cfg_rto_init = RTO_MAX;
    establish_active(s, 32'h0a00_0000, 32'h0b00_0000);
    drive_txe(s, MST_TXE_HOST, 0, snd_nxt[s], 100);
    check_session(s, "timed segment of the first connection");
    repeat (150 * TICK) @(posedge clk);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 8000, 0);
    check_session(s, "long sample taken");
    expect_eq("RTO left by the first connection", eng_st_rto, RTO_MAX);
    cfg_rto_init = RTO_INIT;
    host_cmd(s, MST_CMD_ABORT);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, snd_nxt[s], 0, 1, 0, 0, F_RST);
    check_session(s, "first connection aborted");

    establish_active(s, 32'h0c00_0000, 32'h0d00_0000);
    una = snd_nxt[s];
    offer_host_segments(s, 3, 100);
    check_session(s, "three segments in flight");
    retx_rise[s] = -1;
    drive_seg(s, peer_seq[s], una + 100, F_ACK, 8000, 0);
    drive_seg(s, peer_seq[s], una + 200, F_ACK, 8000, 0);
    wait_request(s, -1, rto - 40, rto + 80 + 64, "retransmission after the first sample");
    m[s].retx = 1;
    m[s].ssthresh = max2(flight(s) / 2, 2 * m[s].smss);
    m[s].cwnd = m[s].smss;
    m[s].recovery = 0;
    m[s].dupacks = 0;
    m[s].acked_bytes = 0;
    check_session(s, "RTO from the initial value");
    drive_txe(s, MST_TXE_RETX, 0, m[s].snd_una, 100);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 8000, 0);
    check_session(s, "all acknowledged after the retransmission");
  endtask

  // Congestion control runs on the effective send MSS (SMSS of RFC 5681), not on the session MSS.
  // Initial windows are 3 x 1,460, 3 x 1,448 and 4 x 524.
  task automatic test_congestion_smss();
    int s = 60;
    bit [31:0] una;

    // Jumbo MSS on both sides without timestamps
    cfg_mss[s] = 16'd9000;
    cfg_ts[s]  = 1'b0;
    establish_active(s, 32'h5000_0000, 32'h6000_0000, 15, 0, 16'hffff, 8960);
    expect_eq("cwnd at MSS 8,960", eng_st_cwnd, 3 * 1460);
    expect_eq("session MSS at MSS 8,960", eng_mss, 8960);
    una = snd_nxt[s];
    offer_host_segments(s, 4, 1000);
    check_session(s, "four segments in flight at MSS 8,960");
    drive_seg(s, peer_seq[s], una + 4000, F_ACK, 16'hffff, 0);
    check_session(s, "slow start at MSS 8,960");
    expect_eq("cwnd after an ACK of 4,000 bytes", eng_st_cwnd, 4 * 1460);
    test_fast_retransmit(s);
    test_rto(s);

    // MSS 1,460 on both sides with timestamps
    s = 61;
    cfg_mss[s] = 16'd1460;
    cfg_ts[s]  = 1'b1;
    establish_active(s, 32'h7000_0000, 32'h8000_0000, 15, 1, 16'hffff, 1460);
    expect_eq("cwnd at MSS 1,460 with timestamps", eng_st_cwnd, 3 * 1448);

    // Offered MSS of 0 with timestamps, passive open
    s = 62;
    cfg_mss[s] = 16'd0;
    cfg_ts[s]  = 1'b1;
    host_cmd(s, MST_CMD_LISTEN);
    check_session(s, "listen, offered MSS 0");
    drive_seg(s, 32'h2345_0000, 0, F_SYN, 8000, 0, 1, 1460, 0, 0, 1, 32'd500);
    check_session(s, "SYN with timestamps, offered MSS 0");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYNACK, m[s].iss, 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_SYN | F_ACK);
    peer_seq[s] = 32'h2345_0001;
    drive_seg(s, peer_seq[s], m[s].iss + 1, F_ACK, 8000, 0, .ts_v(1), .tsval(501));
    check_session(s, "passive established, offered MSS 0");
    expect_eq("cwnd at offered MSS 0 with timestamps", eng_st_cwnd, 4 * 524);
    test_rto(s);
  endtask

  task automatic test_passive_open_and_close(int s);
    host_cmd(s, MST_CMD_LISTEN);
    check_session(s, "listen");
    drive_seg(s, 32'h1234_0000, 0, F_SYN, 8000, 0);
    check_session(s, "syn received");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYNACK, m[s].iss, 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_SYN | F_ACK);
    check_session(s, "syn-ack sent");
    peer_seq[s] = 32'h1234_0001;
    drive_seg(s, peer_seq[s], m[s].iss + 1, F_ACK, 8000, 0);
    check_session(s, "passive established");

    // Our close waits for open orders
    ord_busy[s] = 1'b1;
    host_cmd(s, MST_CMD_CLOSE);
    check_session(s, "close held by an open order");
    ord_busy[s] = 1'b0;
    check_session(s, "FIN requested");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_FIN, snd_nxt[s], 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_FIN | F_ACK);
    check_session(s, "FIN sent");
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 8000, 0);
    check_session(s, "FIN acknowledged");
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK | F_FIN, 8000, 0);
    check_session(s, "peer FIN in FIN-WAIT-2");
    repeat (2 * MSL * TICK * TS_PRESCALE + 100) @(posedge clk);
    model_closed(s);
    check_session(s, "TIME-WAIT expired");
  endtask

  task automatic test_peer_close(int s);
    establish_active(s, 32'h0000_1000, 32'h7000_0000);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK | F_FIN, 8000, 20);
    check_session(s, "peer FIN with data");
    host_cmd(s, MST_CMD_CLOSE);
    check_session(s, "LAST-ACK");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_FIN, snd_nxt[s], 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_FIN | F_ACK);
    check_session(s, "our FIN sent");
    drive_seg(s, m[s].rcv_nxt, snd_nxt[s], F_ACK, 8000, 0);
    check_session(s, "closed by the ACK of our FIN");
  endtask

  task automatic test_simultaneous_close(int s);
    establish_active(s, 32'h8000_0000, 32'h0000_0100);
    host_cmd(s, MST_CMD_CLOSE);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_FIN, snd_nxt[s], 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_FIN | F_ACK);
    check_session(s, "FIN-WAIT-1");
    drive_seg(s, peer_seq[s], snd_nxt[s] - 1, F_ACK | F_FIN, 8000, 0);
    check_session(s, "CLOSING");
    drive_seg(s, peer_seq[s] + 1, snd_nxt[s], F_ACK, 8000, 0);
    check_session(s, "TIME-WAIT after simultaneous close");
  endtask

  task automatic test_simultaneous_open(int s);
    host_cmd(s, MST_CMD_OPEN, 32'h5555_0000, 1);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h5555_0000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'h0abc_0000, 0, F_SYN, 4000, 0, 1, 1000);
    check_session(s, "simultaneous open");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYNACK, 32'h5555_0000, 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_SYN | F_ACK);
    drive_seg(s, 32'h0abc_0001, 32'h5555_0001, F_ACK, 4000, 0);
    check_session(s, "simultaneous open established");
    peer_seq[s] = 32'h0abc_0001;
  endtask

  task automatic test_resets();
    int s;
    // SYN-SENT: RST with an acceptable ACK
    s = 20;
    host_cmd(s, MST_CMD_OPEN, 32'h100, 1);
    drive_seg(s, 0, 32'h50, F_RST | F_ACK, 0, 0);
    check_session(s, "RST with a bad ACK in SYN-SENT ignored");
    drive_seg(s, 0, 32'h101, F_RST | F_ACK, 0, 0);
    check_session(s, "RST in SYN-SENT");

    // SYN-RCVD from a passive open goes back to LISTEN
    s = 21;
    host_cmd(s, MST_CMD_LISTEN);
    drive_seg(s, 32'h9000, 0, F_SYN, 4000, 0);
    check_session(s, "passive SYN-RCVD");
    drive_seg(s, 32'h9001, 0, F_RST, 0, 0);
    check_session(s, "RST in SYN-RCVD");

    // A SYN inside the window of a passive SYN-RCVD goes back to LISTEN as well, a retransmitted
    // one is answered with an ACK, and a SYN in an active SYN-RCVD draws a challenge ACK
    s = 40;
    host_cmd(s, MST_CMD_LISTEN);
    drive_seg(s, 32'h9000, 0, F_SYN, 4000, 0);
    check_session(s, "passive SYN-RCVD before a SYN");
    drive_seg(s, 32'h9000, 0, F_SYN, 4000, 0);
    check_session(s, "retransmitted SYN in passive SYN-RCVD answered");
    drive_seg(s, 32'h9001 + 100, 0, F_SYN, 4000, 0);
    check_session(s, "SYN in passive SYN-RCVD returns to LISTEN");
    drive_seg(s, 32'h7777_0000, 0, F_SYN, 4000, 0);
    check_session(s, "LISTEN takes a new SYN");
    drive_seg(s, 32'h7777_0001, 0, F_SYN | F_ACK, 4000, 0);
    check_session(s, "SYN-ACK in the window of passive SYN-RCVD returns to LISTEN");
    s = 41;
    host_cmd(s, MST_CMD_OPEN, 32'h6666_0000, 1);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h6666_0000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'h0def_0000, 0, F_SYN, 4000, 0);
    check_session(s, "active SYN-RCVD");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYNACK, 32'h6666_0000, 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_SYN | F_ACK);
    drive_seg(s, 32'h0def_0001, 0, F_SYN, 4000, 0);
    check_session(s, "SYN in active SYN-RCVD challenged");

    // ESTABLISHED: in-window RST and SYN draw challenge ACKs, out of window is ignored
    s = 22;
    establish_active(s, 32'h2000, 32'h3000);
    drive_seg(s, peer_seq[s] + 10, 0, F_RST, 0, 0);
    check_session(s, "in-window RST challenged");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    drive_seg(s, peer_seq[s] + 32'h0100_0000, 0, F_RST, 0, 0);
    check_session(s, "out-of-window RST ignored");
    drive_seg(s, peer_seq[s], snd_nxt[s], F_SYN | F_ACK, 4000, 0);
    check_session(s, "SYN challenged");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    drive_seg(s, peer_seq[s], 0, F_RST, 0, 0);
    check_session(s, "exact RST in ESTABLISHED");

    // FIN-WAIT-1, CLOSE-WAIT, LAST-ACK and TIME-WAIT
    s = 23;
    establish_active(s, 32'h4000, 32'h5000);
    host_cmd(s, MST_CMD_CLOSE);
    check_session(s, "FIN-WAIT-1 before RST");
    drive_seg(s, peer_seq[s], 0, F_RST, 0, 0);
    check_session(s, "RST in FIN-WAIT-1");
    s = 24;
    establish_active(s, 32'h6000, 32'h7000);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK | F_FIN, 4000, 0);
    check_session(s, "CLOSE-WAIT before RST");
    drive_seg(s, m[s].rcv_nxt, 0, F_RST, 0, 0);
    check_session(s, "RST in CLOSE-WAIT");
    s = 25;
    establish_active(s, 32'h6000, 32'h7000);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK | F_FIN, 4000, 0);
    host_cmd(s, MST_CMD_CLOSE);
    check_session(s, "LAST-ACK before RST");
    drive_seg(s, m[s].rcv_nxt, 0, F_RST, 0, 0);
    check_session(s, "RST in LAST-ACK");
    s = 26;
    test_simultaneous_close(s);
    drive_seg(s, m[s].rcv_nxt - 1, snd_nxt[s], F_ACK | F_FIN, 8000, 0);
    check_session(s, "retransmitted FIN in TIME-WAIT");
    drive_seg(s, m[s].rcv_nxt, 0, F_RST, 0, 0);
    check_session(s, "RST in TIME-WAIT");
    s = 28;
    establish_active(s, 32'h9000, 32'ha000);
    host_cmd(s, MST_CMD_CLOSE);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_FIN, snd_nxt[s], 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_FIN | F_ACK);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 4000, 0);
    check_session(s, "FIN-WAIT-2 before RST");
    drive_seg(s, peer_seq[s], 0, F_RST, 0, 0);
    check_session(s, "RST in FIN-WAIT-2");
    s = 29;
    establish_active(s, 32'hb000, 32'hc000);
    host_cmd(s, MST_CMD_CLOSE);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_FIN, snd_nxt[s], 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_FIN | F_ACK);
    drive_seg(s, peer_seq[s], snd_nxt[s] - 1, F_ACK | F_FIN, 4000, 0);
    check_session(s, "CLOSING before RST");
    drive_seg(s, m[s].rcv_nxt, 0, F_RST, 0, 0);
    check_session(s, "RST in CLOSING");

    // Host abort sends RST and resets the session
    s = 27;
    establish_active(s, 32'h6000, 32'h7000);
    host_cmd(s, MST_CMD_ABORT);
    check_session(s, "host abort");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, snd_nxt[s], 0, 1, 0, 0, F_RST);
    check_session(s, "RST sent");
    host_cmd(s, MST_CMD_CLOSE);
    host_cmd(s, 7);
    check_session(s, "bad commands refused");
  endtask

  // Segments that the non-synchronized states answer with a reset, and the abort form after them.
  task automatic test_reset_replies();
    int s;
    int replies_before = rst_replies;

    // LISTEN
    s = 30;
    host_cmd(s, MST_CMD_LISTEN);
    drive_seg(s, 32'h1111_0000, 32'habcd_0123, F_ACK, 1000, 0);
    check_session(s, "ACK in LISTEN answered with SEQ=SEG.ACK");
    drive_seg(s, 32'h1111_0000, 32'h0bad_0000, F_RST | F_ACK, 0, 0);
    check_session(s, "RST in LISTEN ignored, reply kept");
    drive_seg(s, 32'h2222_0000, 32'h0000_0005, F_ACK | F_FIN, 1000, 30);
    check_session(s, "newer ACK in LISTEN replaces the reply");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, 32'h0000_0005, 0, 1, 0, 0, F_RST);
    check_session(s, "reply sent from LISTEN");
    drive_seg(s, 32'h3333_0000, 32'h9, F_SYN | F_ACK, 1000, 0);
    check_session(s, "SYN-ACK in LISTEN answered");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, 32'h9, 0, 1, 0, 0, F_RST);

    // SYN-RCVD: SEG.ACK at SND.UNA and beyond SND.NXT
    drive_seg(s, 32'h4444_0000, 0, F_SYN, 4000, 0);
    check_session(s, "SYN-RCVD for the reply cases");
    drive_seg(s, 32'h4444_0001, m[s].iss, F_ACK, 4000, 0);
    check_session(s, "SYN-RCVD ACK of ISS answered");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, m[s].iss, 0, 1, 0, 0, F_RST);
    drive_seg(s, 32'h4444_0001, m[s].iss + 2, F_ACK, 4000, 0);
    check_session(s, "SYN-RCVD ACK beyond SND.NXT answered");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYNACK, m[s].iss, 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_SYN | F_ACK);
    check_session(s, "SYN-ACK leaves the reply pending");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, m[s].iss + 2, 0, 1, 0, 0, F_RST);
    drive_seg(s, 32'h4444_0001, m[s].iss + 1, F_ACK, 4000, 0);
    check_session(s, "SYN-RCVD then ESTABLISHED");

    // SYN-SENT: SEG.ACK at ISS and beyond SND.NXT, and an RST with a bad ACK
    s = 31;
    host_cmd(s, MST_CMD_OPEN, 32'h4000_0000, 1);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h4000_0000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'h7777_0000, 32'h4000_0000, F_SYN | F_ACK, 4000, 0);
    check_session(s, "SYN-SENT ACK of ISS answered");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, 32'h4000_0000, 0, 1, 0, 0, F_RST);
    check_session(s, "SYN-SENT reply sent");
    drive_seg(s, 32'h7777_0000, 32'h4000_0002, F_ACK, 4000, 0);
    check_session(s, "SYN-SENT ACK beyond SND.NXT answered");
    drive_seg(s, 32'h7777_0000, 32'h4000_0009, F_RST | F_ACK, 0, 0);
    check_session(s, "SYN-SENT RST with a bad ACK dropped");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, 32'h4000_0002, 0, 1, 0, 0, F_RST);
    drive_seg(s, 32'h7777_0000, 32'h4000_0001, F_SYN | F_ACK, 4000, 0);
    check_session(s, "SYN-SENT then ESTABLISHED");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);

    // A reply still pending when the host aborts becomes the SND.NXT form
    s = 34;
    host_cmd(s, MST_CMD_LISTEN);
    drive_seg(s, 32'h5000, 0, F_SYN, 4000, 0);
    check_session(s, "SYN-RCVD before the abort");
    drive_seg(s, 32'h5001, m[s].iss + 7, F_ACK, 4000, 0);
    check_session(s, "reply pending before the abort");
    host_cmd(s, MST_CMD_ABORT);
    check_session(s, "abort takes the SND.NXT form");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, snd_nxt[s], 0, 1, 0, 0, F_RST);
    check_session(s, "abort RST sent");

    // A reply pending in LISTEN is dropped by a close
    s = 35;
    host_cmd(s, MST_CMD_LISTEN);
    drive_seg(s, 32'h6000, 32'h77, F_ACK, 4000, 0);
    host_cmd(s, MST_CMD_CLOSE);
    check_session(s, "close drops the pending reply");
    checks++;
    if (rst_replies - replies_before != 9) begin
      errors++;
      $error("%0d reset replies modelled, expected 9", rst_replies - replies_before);
    end
  endtask

  // RFC 5961 section 5: SEG.ACK below SND.UNA - MAX.SND.WND is dropped with an ACK.
  task automatic test_old_ack();
    int s = 32;
    int old_before = old_acks;
    bit [31:0] una;
    establish_active(s, 32'hffff_fc00, 32'h0100_0000, 15, 0, 600);
    for (int i = 0; i < 4; i++) begin
      offer_txe(s, MST_TXE_ORDER, 0, snd_nxt[s], 500);
      @(posedge clk);
    end
    bld_txe_valid <= 1'b0;
    check_session(s, "orders in flight");
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 900, 0);
    check_session(s, "window grew to 900, all acknowledged");
    una = m[s].snd_una;
    drive_seg(s, peer_seq[s], una - 900, F_ACK, 900, 40);
    peer_seq[s] += 40;
    check_session(s, "ACK at SND.UNA - MAX.SND.WND accepted");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    drive_seg(s, peer_seq[s], una - 901, F_ACK, 900, 40);
    check_session(s, "older ACK dropped with an ACK");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    drive_seg(s, peer_seq[s], una, F_ACK, 100, 0);
    check_session(s, "smaller window keeps MAX.SND.WND");
    drive_seg(s, peer_seq[s], una - 900, F_ACK, 100, 40);
    peer_seq[s] += 40;
    check_session(s, "old ACK inside MAX.SND.WND still accepted");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    checks++;
    if (old_acks - old_before != 1) begin
      errors++;
      $error("%0d old ACKs modelled, expected 1", old_acks - old_before);
    end
  endtask

  // A FIN waits for the session's pending host segments as for its open orders.
  task automatic test_fin_hold(int s);
    establish_active(s, 32'h0123_0000, 32'h0456_0000);
    rtb_host_pending[s] = 1'b1;
    host_cmd(s, MST_CMD_CLOSE);
    check_session(s, "close held by pending host segments");
    ord_busy[s] = 1'b1;
    rtb_host_pending[s] = 1'b0;
    check_session(s, "close held by an order after the host segments");
    ord_busy[s] = 1'b0;
    check_session(s, "FIN requested after both");
    rtb_host_pending[s] = 1'b1;
    check_session(s, "FIN withdrawn for a new host segment");
    rtb_host_pending[s] = 1'b0;
    check_session(s, "FIN requested again");
    // A pending bit that clears for single cycles keeps the FIN down.
    for (int i = 0; i <= 4; i++) begin
      @(negedge clk);
      if (i > 0) expect_eq("FIN while the pending bit toggles", eng_ctrl_req[s*8+MST_CTRL_FIN], 0);
      if (i < 4) rtb_host_pending[s] = (i % 2 == 0);
    end
    check_session(s, "FIN back after the toggling");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_FIN, snd_nxt[s], 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_FIN | F_ACK);
    check_session(s, "FIN sent after the hold");
  endtask

  task automatic test_syn_retries(int s);
    longint rto = RTO_INIT * TICK;
    host_cmd(s, MST_CMD_OPEN, 32'h77, 1);
    for (int i = 0; i <= SYN_RETRIES; i++) begin
      drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h77, 0, 1, 0, wnd_field(s), F_SYN);
      check_session(s, "SYN sent");
      if (i < SYN_RETRIES) begin
        wait_request(s, MST_CTRL_SYN, (rto << i) - 80, (rto << i) + 160, "SYN retry");
        m[s].req_syn = 1;
        check_session(s, "SYN retried");
      end
    end
    repeat ((rto << SYN_RETRIES) + 200) @(posedge clk);
    model_reset(s);
    check_session(s, "SYN retries exhausted");
  endtask

  task automatic test_persist(int s);
    longint rto = RTO_INIT * TICK;
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 0, 0);
    check_session(s, "zero window");
    drive_txe(s, MST_TXE_BLOCKED, 0, snd_nxt[s], 0);
    check_session(s, "blocked");
    wait_request(s, MST_CTRL_PROBE, rto - 40, rto + 160, "window probe");
    m[s].req_probe = 1;
    check_session(s, "probe requested");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_PROBE, snd_nxt[s] - 1, 0);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 1000, 0);
    check_session(s, "window opened");
  endtask

  task automatic test_delayed_ack(int s);
    longint delay = DELACK * TICK;
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, m[s].snd_wnd >> m[s].snd_ws, 30);
    peer_seq[s] += 30;
    check_session(s, "delayed ACK armed");
    wait_request(s, MST_CTRL_ACK, delay - 2 * TICK, delay + 200, "delayed ACK");
    m[s].req_ack = 1;
    m[s].delack  = 0;
    check_session(s, "delayed ACK due");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    check_session(s, "delayed ACK sent");
  endtask

  task automatic test_keepalive(int s);
    int idle = 20;
    longint delay = idle * TICK * TS_PRESCALE;
    cfg_keepalive_idle = idle;
    establish_active(s, 32'h4444_0000, 32'h5555_0000);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 8000, 0);
    check_session(s, "keepalive armed");
    for (int probe = 0; probe < 2; probe++) begin
      wait_request(s, MST_CTRL_KEEPALIVE, delay - 3 * TICK * TS_PRESCALE - 40, delay + 200,
                   "keepalive probe");
      m[s].req_ka = 1;
      check_session(s, "keepalive requested");
      drive_txe(s, MST_TXE_CTRL, MST_CTRL_KEEPALIVE, snd_nxt[s] - 1, 0);
      check_session(s, "keepalive sent");
    end
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, 8000, 0);
    check_session(s, "peer answered");
    cfg_keepalive_idle = 0;
  endtask

  // Random segments, acknowledgements and transmit events on one session
  task automatic test_random(int s, int ops);
    bit [31:0] tsval = 2000;
    cfg_ws[s] = 3;
    cfg_ts[s] = 1;
    cfg_quota[s] = 24'd20000;
    establish_active(s, $urandom, $urandom, 4, 1);
    for (int op = 0; op < ops; op++) begin
      int kind = $urandom_range(0, 9);
      bit [31:0] ack;
      int flight_now = flight(s);
      if (op % 6 == 5) kind = 10;
      if (op % 4 == 3) kind = 11;
      tsval += $urandom_range(0, 3);
      case (kind)
        0, 1, 2, 3, 4: begin
          int len = $urandom_range(0, 1460);
          int shift;
          bit [31:0] seq;
          case ($urandom_range(0, 4))
            0: shift = -$urandom_range(1, 1500);
            1: shift = $urandom_range(1, 1500);
            2: shift = -2 * len - $urandom_range(1, 100);
            default: shift = 0;
          endcase
          seq = m[s].rcv_nxt + shift;
          ack = m[s].snd_una + $urandom_range(0, flight_now);
          if ($urandom_range(0, 19) == 0) ack = snd_nxt[s] + $urandom_range(1, 100);
          drive_seg(s, seq, ack, F_ACK, $urandom_range(0, 3000), len, .ts_v(1),
                    .tsval(($urandom_range(0, 9) == 0) ? tsval - 50 : tsval));
        end
        5, 6: if (flight_now < 20000) drive_txe(s, MST_TXE_ORDER, 0, snd_nxt[s], $urandom_range(1, 1000));
        7: host_cmd(s, MST_CMD_CREDIT, $urandom_range(0, 3000));
        8: if (m[s].retx) drive_txe(s, MST_TXE_RETX, 0, m[s].snd_una, 100);
        9: drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0, $urandom_range(0, 1),
                     m[s].rcv_nxt - $urandom_range(0, 1));
        10: drive_seg(s, m[s].rcv_nxt, snd_nxt[s], F_ACK, 3000, 0, .ts_v(1), .tsval(tsval));
        default: drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
      endcase
      check_session(s, $sformatf("random op %0d kind %0d", op, kind));
    end
  endtask

  // Back-to-back events of every source on one session, with an RTO due in the middle.
  task automatic test_event_rate(int s);
    longint rto = RTO_INIT * TICK;
    longint start;
    int summaries_offered;
    cfg_ts[s] = 0;
    establish_active(s, 32'h0, 32'hffff_ff80);
    drive_txe(s, MST_TXE_HOST, 0, snd_nxt[s], 100);
    check_session(s, "rate test armed");
    retx_rise[s] = -1;
    repeat (rto - 150) @(posedge clk);
    rxc_time.delete();
    start = cycle;
    // Rounds of four summaries on consecutive cycles, a transmit event and every
    // other round a credit return, leaving slots for the timer expiry.
    // One process drives the summaries and the transmit event, and the credit waits for the
    // first summary, so the model sees them in the same order in every simulator.
    for (int round = 0; round < 12; round++) begin
      summaries_offered = 0;
      fork
        begin
          for (int i = 0; i < 4; i++) begin
            offer_seg(s, peer_seq[s], m[s].snd_una, F_ACK, m[s].snd_wnd >> m[s].snd_ws, 20);
            summaries_offered++;
            if (i == 1)
              offer_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0, 1, peer_seq[s] - 20);
            @(posedge clk);
            if (i == 1) bld_txe_valid <= 1'b0;
            while (!prs_sum_ready) @(posedge clk);
            peer_seq[s] += 20;
          end
          prs_sum_valid <= 1'b0;
        end
        if (round % 2 == 1) begin
          wait (summaries_offered > 0);
          host_cmd(s, MST_CMD_CREDIT, 10);
        end
      join
      repeat (6) @(posedge clk);
    end
    settle(40);
    checks++;
    if (retx_rise[s] < start || retx_rise[s] > cycle) begin
      errors++;
      $error("RTO did not fire inside the burst (rose at %0d, burst from %0d)", retx_rise[s],
             start);
    end
    m[s].retx = 1;
    m[s].ssthresh = max2(flight(s) / 2, 2 * m[s].smss);
    m[s].cwnd = m[s].smss;
    for (int i = 1; i < 4; i++) begin
      checks++;
      if (rxc_time[i] - rxc_time[i-1] != 2) begin
        errors++;
        $error("decisions %0d cycles apart, expected 2", rxc_time[i] - rxc_time[i-1]);
      end
    end
    check_session(s, "after the event burst");

    // A summary followed by a transmit event 1 to 6 cycles later, covering the
    // forwarding distance and the one-cycle hold of a just-written session.
    drive_txe(s, MST_TXE_RETX, 0, m[s].snd_una, 100);
    drive_seg(s, peer_seq[s], snd_nxt[s], F_ACK, m[s].snd_wnd >> m[s].snd_ws, 0);
    check_session(s, "before the gap sweep");
    for (int gap = 1; gap <= 6; gap++) begin
      drive_seg(s, peer_seq[s], m[s].snd_una, F_ACK, m[s].snd_wnd >> m[s].snd_ws, 40);
      peer_seq[s] += 40;
      repeat (gap - 1) @(posedge clk);
      drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
      check_session(s, $sformatf("transmit event %0d cycles after a summary", gap));
    end
  endtask

  task automatic expect_cack_counts(string where);
    settle();
    expect_eq({where, ": challenge ACKs granted"}, eng_cnt_cack_sent, cack_sent);
    expect_eq({where, ": challenge ACKs suppressed"}, eng_cnt_cack_dropped, cack_dropped);
  endtask

  // The limit counts the challenge ACKs of every session in its window.
  task automatic test_challenge_limit(int s, int t);
    establish_active(s, 32'h1_0000, 32'h2_0000);
    establish_active(t, 32'h3_0000, 32'h4_0000);
    expect_cack_counts("before the limit");
    cfg_cack_limit = 16'(cack_window + 3);
    for (int i = 0; i < 5; i++) begin
      int session = (i % 2 == 0) ? s : t;
      case (i % 3)
        0: drive_seg(session, peer_seq[session] + 10, 0, F_RST, 0, 0);
        1: drive_seg(session, peer_seq[session], snd_nxt[session], F_SYN | F_ACK, 4000, 0);
        default: drive_seg(session, peer_seq[session], m[session].snd_una - 32'h0100_0000, F_ACK,
                           4000, 0);
      endcase
      check_session(session, $sformatf("challenge %0d with room for 3", i));
      if (m[session].req_ack) drive_txe(session, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[session], 0);
    end
    expect_cack_counts("limit reached");
    // ordinary ACKs are not limited
    drive_seg(s, peer_seq[s] + 32'h0100_0000, snd_nxt[s], F_ACK, 4000, 0);
    check_session(s, "out-of-window segment answered at the limit");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    drive_seg(s, peer_seq[s], snd_nxt[s] + 32'h100, F_ACK, 4000, 0);
    check_session(s, "ACK above SND.NXT answered at the limit");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
    cfg_cack_limit = 16'd0;
    drive_seg(t, peer_seq[t] + 10, 0, F_RST, 0, 0);
    check_session(t, "challenge with a limit of 0");
    expect_cack_counts("limit of 0");
    // A short interval ends the window, after which one challenge is granted again.
    cfg_cack_limit = 16'(cack_window);
    cfg_cack_interval = 32'd3;
    repeat (10 * TICK) @(posedge clk);
    cack_window = 0;
    drive_seg(s, peer_seq[s] + 10, 0, F_RST, 0, 0);
    check_session(s, "challenge in a new window");
    expect_cack_counts("new window");
    cfg_cack_limit = 16'hffff;
    cfg_cack_interval = 32'hffff_ffff;
  endtask


  // SILLY-WINDOW AVOIDANCE
  // Unscaled first, so every field is the edge distance itself.
  task automatic test_sws_unscaled(int s);
    bit [31:0] iss = 32'h3000_0000;
    int updates_before = window_updates;
    cfg_quota[s] = 24'd20000;
    cfg_mss[s] = 16'd1460;
    establish_active(s, iss, 32'h4000_0000);
    expect_eq("SYN-ACK window shown", m[s].radv, 32'h4000_0001 + 20000);
    for (int i = 0; i < 3; i++) begin
      offer_seg(s, peer_seq[s], iss + 1, F_ACK, 8000, 1000);
      peer_seq[s] += 1000;
      take_seg();
    end
    prs_sum_valid <= 1'b0;
    check_session(s, "3000 bytes held by the host");
    expect_eq("window shrinks with the data", wnd_field(s), 17000);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    host_cmd(s, MST_CMD_CREDIT, 1000);
    check_session(s, "credit below the threshold");
    expect_eq("window kept at R.adv", wnd_field(s), 17000);
    expect_eq("no window update", eng_ctrl_req[s*8+MST_CTRL_ACK], 0);
    host_cmd(s, MST_CMD_CREDIT, 459);
    check_session(s, "credit one byte short");
    expect_eq("no window update one byte short", eng_ctrl_req[s*8+MST_CTRL_ACK], 0);
    host_cmd(s, MST_CMD_CREDIT, 1);
    check_session(s, "credit reaches the MSS");
    expect_eq("window update requested", eng_ctrl_req[s*8+MST_CTRL_ACK], 1);
    expect_eq("window opens to R", wnd_field(s), 18460);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    check_session(s, "window update sent");

    // An order frame carries the window of the rule as well and moves R.adv
    host_cmd(s, MST_CMD_CREDIT, 1000);
    drive_txe(s, MST_TXE_ORDER, 0, snd_nxt[s], 50);
    check_session(s, "order frame with the kept window");
    expect_eq("order frame kept R.adv", wnd_field(s), 18460);
    host_cmd(s, MST_CMD_CREDIT, 540);
    check_session(s, "credit returns the rest");
    expect_eq("second window update", eng_ctrl_req[s*8+MST_CTRL_ACK], 1);
    drive_txe(s, MST_TXE_ORDER, 0, snd_nxt[s], 50);
    check_session(s, "order frame shows the full window");
    expect_eq("request cleared by the order frame", eng_ctrl_req[s*8+MST_CTRL_ACK], 0);

    // A frame that never left with a good FCS moves nothing
    host_cmd(s, MST_CMD_ABORT);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, snd_nxt[s], 0, 1, 0, 0, F_RST);
    check_session(s, "aborted");
    expect_eq("window updates asked", window_updates - updates_before, 2);
  endtask

  // A full buffer shows a zero window, which stays shut until half the quota or an MSS is back.
  task automatic test_sws_zero_window(int s);
    bit [31:0] iss = 32'h0000_7000;
    cfg_quota[s] = 24'd2000;
    cfg_mss[s] = 16'd0;  // 536 offered
    establish_active(s, iss, 32'hffff_fc00);
    drive_seg(s, peer_seq[s], iss + 1, F_ACK, 8000, 1200);
    peer_seq[s] += 1200;
    drive_seg(s, peer_seq[s], iss + 1, F_ACK, 8000, 1000);
    peer_seq[s] += 800;
    check_session(s, "buffer full across the wrap");
    expect_eq("zero window", wnd_field(s), 0);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    host_cmd(s, MST_CMD_CREDIT, 535);
    check_session(s, "credit one byte below 536");
    expect_eq("window stays shut", eng_rcv_wnd, 0);
    expect_eq("no update below 536", eng_ctrl_req[s*8+MST_CTRL_ACK], 0);
    drive_seg(s, peer_seq[s], iss + 1, F_ACK, 8000, 0);
    check_session(s, "window probe answered by the rule");
    host_cmd(s, MST_CMD_CREDIT, 1);
    check_session(s, "credit reaches 536");
    expect_eq("window opens to 536", eng_rcv_wnd, 536);
    expect_eq("update requested at 536", eng_ctrl_req[s*8+MST_CTRL_ACK], 1);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    check_session(s, "update sent");

    // Half the quota is the smaller threshold here
    cfg_mss[s] = 16'd1460;
    drive_seg(s, peer_seq[s], iss + 1, F_ACK, 8000, 536);
    peer_seq[s] += 536;
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    host_cmd(s, MST_CMD_CREDIT, 999);
    check_session(s, "credit of 999 against a threshold of 1000");
    expect_eq("no update below quota / 2", eng_ctrl_req[s*8+MST_CTRL_ACK], 0);
    host_cmd(s, MST_CMD_CREDIT, 1);
    check_session(s, "credit reaches quota / 2");
    expect_eq("update at quota / 2", eng_ctrl_req[s*8+MST_CTRL_ACK], 1);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    check_session(s, "second update sent");
  endtask

  // With a receive scale the field rounds down, so R.adv can sit up to one unit past the edge that
  // the next field shows, and it is never pulled back.
  task automatic test_sws_scaled(int s);
    bit [31:0] iss = 32'h7fff_fff0;
    bit [31:0] radv_before;
    cfg_quota[s] = 24'd200000;
    cfg_mss[s] = 16'd1460;
    cfg_ws[s] = 4'd7;
    establish_active(s, iss, 32'h8000_1000, 2);
    expect_eq("handshake ACK shows the scaled space", m[s].radv, m[s].rcv_nxt + (1562 << 7));
    radv_before = m[s].radv;
    drive_seg(s, peer_seq[s], iss + 1, F_ACK, 8000, 100);
    peer_seq[s] += 100;
    check_session(s, "100 bytes in, edge not on a unit");
    expect_eq("field rounds down", eng_rcv_wnd, ((1562 << 7) - 100) >> 7);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    check_session(s, "ACK with a rounded field");
    expect_eq("R.adv not pulled back", m[s].radv, radv_before);
    for (int i = 0; i < 4; i++) begin
      offer_seg(s, peer_seq[s], iss + 1, F_ACK, 8000, 1000);
      peer_seq[s] += 1000;
      take_seg();
    end
    prs_sum_valid <= 1'b0;
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    host_cmd(s, MST_CMD_CREDIT, 1300);
    check_session(s, "scaled credit below the threshold");
    expect_eq("scaled window kept", eng_ctrl_req[s*8+MST_CTRL_ACK], 0);
    host_cmd(s, MST_CMD_CREDIT, 1300);
    check_session(s, "scaled credit past the threshold");
    expect_eq("scaled update requested", eng_ctrl_req[s*8+MST_CTRL_ACK], 1);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, iss + 1, 0);
    check_session(s, "scaled update sent");
    cfg_ws[s] = 4'd15;
  endtask

  // DATA ON A SYN
  task automatic test_syn_data();
    int s;
    rxc_t e;
    int commits_before = syn_data_commits;

    // SYN-ACK with data: committed from IRS + 1 and acknowledged by the handshake ACK
    s = 14;
    cfg_quota[s] = 24'd20000;
    host_cmd(s, MST_CMD_OPEN, 32'h2000, 1);
    check_session(s, "open for a SYN-ACK with data");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h2000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'hffff_ff80, 32'h2001, F_SYN | F_ACK, 8000, 300);
    check_session(s, "SYN-ACK with 300 bytes");
    expect_eq("RCV.NXT past the SYN data", m[s].rcv_nxt, 32'(32'hffff_ff81 + 300));
    expect_eq("handshake ACK requested", eng_ctrl_req[s*8+MST_CTRL_ACK], 1);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, 32'h2001, 0);
    check_session(s, "handshake ACK covers the data");
    peer_seq[s] = m[s].rcv_nxt;
    drive_seg(s, peer_seq[s], 32'h2001, F_ACK, 8000, 100);
    check_session(s, "data after the SYN-ACK data");

    // SYN-ACK data cut to the quota
    s = 15;
    cfg_quota[s] = 24'd120;
    host_cmd(s, MST_CMD_OPEN, 32'h3000, 1);
    check_session(s, "open with a small quota");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h3000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'h0000_5000, 32'h3001, F_SYN | F_ACK, 8000, 500);
    check_session(s, "SYN-ACK data cut to the window");
    expect_eq("RCV.NXT after the cut", m[s].rcv_nxt, 32'h0000_5001 + 120);
    expect_eq("zero window after the cut", eng_rcv_wnd, 0);

    // SYN-ACK with data and an unacceptable ACK: reset reply, nothing taken
    s = 16;
    host_cmd(s, MST_CMD_OPEN, 32'h4000, 1);
    check_session(s, "open before a bad SYN-ACK");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h4000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'h0000_6000, 32'h4005, F_SYN | F_ACK, 8000, 200);
    check_session(s, "SYN-ACK with data and a bad ACK");
    host_cmd(s, MST_CMD_ABORT);
    check_session(s, "SYN-SENT aborted before its SYN retries");

    // SYN without ACK in LISTEN: payload neither committed nor acknowledged
    s = 17;
    host_cmd(s, MST_CMD_LISTEN);
    drive_seg(s, 32'h0100_0000, 0, F_SYN, 8000, 400);
    check_session(s, "SYN with data in LISTEN");
    expect_eq("RCV.NXT is IRS + 1", eng_rcv_nxt, 32'h0100_0001);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYNACK, m[s].iss, 0, 1, m[s].rcv_nxt, wnd_field(s),
              F_SYN | F_ACK);
    drive_seg(s, 32'h0100_0001, m[s].iss + 1, F_ACK, 8000, 400);
    check_session(s, "data sent again after the handshake");

    // SYN without ACK in SYN-SENT (simultaneous open)
    s = 18;
    host_cmd(s, MST_CMD_OPEN, 32'h6000, 1);
    check_session(s, "open before a SYN with data");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h6000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'h0200_0000, 0, F_SYN, 8000, 64);
    check_session(s, "SYN with data at a simultaneous open");
    expect_eq("RCV.NXT is IRS + 1 at a simultaneous open", eng_rcv_nxt, 32'h0200_0001);
    host_cmd(s, MST_CMD_ABORT);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, 32'h6001, 0, 1, 0, 0, F_RST);
    check_session(s, "simultaneous open aborted");
    expect_eq("SYN-ACK data commits", syn_data_commits - commits_before, 2);
  endtask

  // FIN ON THE SYN-ACK
  // RFC 9293 section 3.10.7.3: an acceptable SYN-ACK moves SYN-SENT to ESTABLISHED and processing
  // goes on with the text and the FIN, so the session ends in CLOSE-WAIT with RCV.NXT past the
  // payload and the FIN, and the handshake ACK acknowledges both.
  task automatic test_syn_fin();
    int s;
    int fins_before = syn_fins;

    // No payload: RCV.NXT = IRS + 2
    s = 37;
    host_cmd(s, MST_CMD_OPEN, 32'h0001_0000, 1);
    check_session(s, "open before a SYN-ACK with FIN");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h0001_0000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'h7fff_fff0, 32'h0001_0001, F_SYN | F_ACK | F_FIN, 8000, 0);
    check_session(s, "SYN-ACK with FIN");
    expect_eq("CLOSE-WAIT after a SYN-ACK with FIN", eng_state, MST_STATE_CLOSE_WAIT);
    expect_eq("RCV.NXT past the SYN and the FIN", eng_rcv_nxt, 32'h7fff_fff2);
    expect_eq("SND.UNA past our SYN", eng_snd_una, 32'h0001_0001);
    expect_eq("handshake ACK asked for", eng_ctrl_req[s*8+MST_CTRL_ACK], 1);
    expect_eq("state event of the end state", evt_state[s], MST_STATE_CLOSE_WAIT);
    expect_eq("sendable in CLOSE-WAIT", eng_sendable[s], 1);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, 32'h0001_0001, 0, 1, 32'h7fff_fff2);
    check_session(s, "handshake ACK over the FIN");
    expect_eq("no ACK left after the handshake ACK", eng_ctrl_req[s*8+MST_CTRL_ACK], 0);
    host_cmd(s, MST_CMD_CLOSE);
    check_session(s, "close after a FIN on the SYN-ACK");
    expect_eq("LAST-ACK after the close", eng_state, MST_STATE_LAST_ACK);

    // Payload and FIN, all inside the window, across the receive wrap: RCV.NXT = IRS + 1 + 100 + 1
    s = 38;
    cfg_quota[s] = 24'd20000;
    host_cmd(s, MST_CMD_OPEN, 32'h0002_0000, 1);
    check_session(s, "open before a SYN-ACK with data and FIN");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h0002_0000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'hffff_fffe, 32'h0002_0001, F_SYN | F_ACK | F_FIN, 8000, 100);
    check_session(s, "SYN-ACK with 100 bytes and FIN");
    expect_eq("CLOSE-WAIT after data and FIN", eng_state, MST_STATE_CLOSE_WAIT);
    expect_eq("RCV.NXT past the data and the FIN", eng_rcv_nxt, 32'h0000_0064);

    // Payload cut to the quota: the FIN lies beyond the window and is not taken
    s = 39;
    cfg_quota[s] = 24'd120;
    host_cmd(s, MST_CMD_OPEN, 32'h0003_0000, 1);
    check_session(s, "open before a cut SYN-ACK with FIN");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h0003_0000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'h0000_9000, 32'h0003_0001, F_SYN | F_ACK | F_FIN, 8000, 300);
    check_session(s, "SYN-ACK with FIN and data past the quota");
    expect_eq("ESTABLISHED when the FIN is outside the window", eng_state,
              MST_STATE_ESTABLISHED);
    expect_eq("RCV.NXT at the cut", eng_rcv_nxt, 32'h0000_9001 + 120);

    // An unacceptable ACK is answered with a reset, and the FIN is not taken
    s = 42;
    host_cmd(s, MST_CMD_OPEN, 32'h0004_0000, 1);
    check_session(s, "open before a bad SYN-ACK with FIN");
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_SYN, 32'h0004_0000, 0, 1, 0, wnd_field(s), F_SYN);
    drive_seg(s, 32'h0000_a000, 32'h0004_0009, F_SYN | F_ACK | F_FIN, 8000, 10);
    check_session(s, "SYN-ACK with FIN and a bad ACK");
    expect_eq("still SYN-SENT", eng_state, MST_STATE_SYN_SENT);
    expect_eq("reset reply SEQ=SEG.ACK", eng_rst_seq, 32'h0004_0009);
    host_cmd(s, MST_CMD_ABORT);
    check_session(s, "bad SYN-ACK with FIN aborted");
    expect_eq("FINs taken on a SYN-ACK", syn_fins - fins_before, 2);
  endtask

  // RESET REPLIES FOR SESSIONS CLOSED IN THE QUEUE
  // RFC 9293 section 3.10.7.1 answers a segment of a CLOSED connection with a reset. The engine
  // asks for it with the segment's fields and the session's tuple.
  task automatic test_closed_replies(int s, int t);
    int replies_before = closed_replies;

    // Data queued behind the exact RST that closes the session, with and without ACK, then
    // a FIN and an RST that gets no reply
    establish_active(s, 32'h0005_0000, 32'h0006_0000);
    offer_seg(s, peer_seq[s], 0, F_RST, 0, 0);
    @(posedge clk);
    while (!prs_sum_ready) @(posedge clk);
    offer_seg(s, peer_seq[s], 32'h0005_0001, F_ACK, 4000, 100);
    @(posedge clk);
    while (!prs_sum_ready) @(posedge clk);
    offer_seg(s, peer_seq[s] + 100, 0, 8'h00, 4000, 50);
    @(posedge clk);
    while (!prs_sum_ready) @(posedge clk);
    offer_seg(s, peer_seq[s] + 150, 0, F_FIN, 4000, 0);
    @(posedge clk);
    while (!prs_sum_ready) @(posedge clk);
    offer_seg(s, peer_seq[s] + 151, 32'h0005_0001, F_RST | F_ACK, 0, 0);
    @(posedge clk);
    while (!prs_sum_ready) @(posedge clk);
    prs_sum_valid <= 1'b0;
    check_session(s, "segments queued behind the RST that closed the session");
    expect_eq("replies to queued segments", closed_replies - replies_before, 3);

    // A closed session whose tuple port is shared with the hash of an open on another session
    for (int i = 0; i < 24; i++) begin
      randomize_tuple(t);
      fork
        for (int k = 0; k < 12; k++) begin
          offer_seg(s, $urandom, $urandom, ($urandom_range(0, 1) ? F_ACK : 8'h00) |
                    ($urandom_range(0, 3) == 0 ? F_FIN : 8'h00), 4000, $urandom_range(0, 1460));
          @(posedge clk);
          while (!prs_sum_ready) @(posedge clk);
          prs_sum_valid <= 1'b0;
          repeat ($urandom_range(1, 3)) @(posedge clk);
        end
        begin
          repeat ($urandom_range(0, 10)) @(posedge clk);
          timed_cmd(t, MST_CMD_OPEN, 0, 0, ISS_HASH_CYCLES);
        end
      join
      prs_sum_valid <= 1'b0;
      check_session(s, $sformatf("replies beside hashed open %0d", i));
      check_session(t, $sformatf("hashed open %0d beside replies", i));
      host_cmd(t, MST_CMD_ABORT);
      check_session(t, $sformatf("hashed open %0d aborted", i));
    end
    $display("reset replies for closed sessions: %0d", closed_replies - replies_before);
  endtask

  // Random quota, MSS and scale, with summaries, transmit events and credits offered back to
  // back, and the view port watched on every cycle.
  task automatic test_random_sws(int s, int ops);
    int quotas[4] = '{1000, 3000, 20000, 300000};
    cfg_quota[s] = quotas[$urandom_range(0, 3)];
    cfg_mss[s] = ($urandom_range(0, 3) == 0) ? 16'd0 : 16'($urandom_range(200, 1460));
    cfg_ws[s] = ($urandom_range(0, 2) == 0) ? 4'd15 : 4'($urandom_range(0, 9));
    $display("random window test: quota %0d, MSS %0d, scale %0d", cfg_quota[s], cfg_mss[s],
             cfg_ws[s]);
    establish_active(s, $urandom, $urandom, 3);
    watch_session = s;
    watch_note(s);
    for (int op = 0; op < ops; op++) begin
      int burst = $urandom_range(1, 4);
      for (int b = 0; b < burst; b++) begin
        int len = $urandom_range(0, 800);
        bit [31:0] seq = m[s].rcv_nxt + (($urandom_range(0, 5) == 0) ? -$urandom_range(1, 300) : 0);
        int pick = $urandom_range(0, 3);
        case (pick)
          0: begin
            offer_seg(s, seq, snd_nxt[s], F_ACK, 8000, len);
            offer_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0);
          end
          1: offer_seg(s, seq, snd_nxt[s], F_ACK, 8000, len);
          2: offer_txe(s, MST_TXE_CTRL, MST_CTRL_ACK, snd_nxt[s], 0, $urandom_range(0, 3) != 0);
          default: offer_txe(s, MST_TXE_ORDER, 0, snd_nxt[s], 0);
        endcase
        @(posedge clk);
        prs_sum_valid <= 1'b0;
        bld_txe_valid <= 1'b0;
        // The engine takes one event every two cycles, so the queues never fill.
        repeat ((pick == 0) ? 3 : 1) @(posedge clk);
      end
      if ($urandom_range(0, 2) == 0) host_cmd(s, MST_CMD_CREDIT, $urandom_range(0, 1500));
      check_session(s, $sformatf("random window op %0d", op));
    end
    watch_session = -1;
    host_cmd(s, MST_CMD_ABORT);
    drive_txe(s, MST_TXE_CTRL, MST_CTRL_RST, snd_nxt[s], 0, 1, 0, 0, F_RST);
    check_session(s, "random window session aborted");
  endtask

  task automatic test_reset_mid_traffic(int s);
    bit [31:0] rdata;
    bit err;
    establish_active(s, 32'h10, 32'h20);
    fork
      for (int i = 0; i < 3; i++) begin
        drive_seg(s, peer_seq[s] + 10 * i, 32'h11, F_ACK, 100, 10);
        @(posedge clk);
      end
      begin
        repeat (5) @(posedge clk);
        rst <= 1'b1;
        @(posedge clk);
        rst <= 1'b0;
        // A command register access in the first cycle after reset
        reg_access(1, 4, 32'h1234, rdata, err);
        expect_eq("ARG write after reset", err, 0);
      end
    join
    settle(4);
    got_rxc.delete();
    exp_rxc.delete();
    got_rsp.delete();
    exp_rsp.delete();
    for (int i = 0; i < S; i++) begin
      int resets = m[i].resets;
      evt_seen[i] = 0;
      m[i] = empty_model;
      m[i].resets = resets;
    end
    reg_access(0, 4, 0, rdata, err);
    expect_eq("ARG readback", rdata, 32'h1234);
    check_session(s, "closed after reset");
    host_cmd(s, MST_CMD_OPEN, 32'h99, 1);
    check_session(s, "open after reset");
  endtask


  // ISS FROM THE HASH
  task automatic randomize_tuple(int s);
    tuple_peer_ip[s]    = $urandom;
    tuple_peer_port[s]  = $urandom;
    tuple_local_port[s] = $urandom;
  endtask

  // Command write answered no earlier than the hash allows
  task automatic timed_cmd(int s, int code, bit [31:0] arg, bit iss_valid, int min_cycles);
    longint start;
    bit [31:0] rdata;
    bit err, exp_err;
    model_cmd(s, code, arg, iss_valid, exp_err);
    reg_access(1, 4, arg, rdata, err);
    start = cycle;
    reg_access(1, 0, code | (s << 8) | (iss_valid << 16), rdata, err);
    expect_eq("command error", err, exp_err);
    checks++;
    if (cycle - start < min_cycles) begin
      errors++;
      $error("command %0d answered after %0d cycles, before its hash", code, cycle - start);
    end
  endtask

  task automatic test_iss_hash(int s, int t);
    bit [31:0] first_iss;
    bit [31:0] rdata;
    bit err;

    // Active open: F of the tuple and key at the command, M at the command
    randomize_tuple(s);
    timed_cmd(s, MST_CMD_OPEN, 32'hdead_beef, 0, ISS_HASH_CYCLES);
    check_session(s, "hashed active open");
    host_cmd(s, MST_CMD_ABORT);
    check_session(s, "hashed active open aborted");

    // A new key and local IP take effect for the next command
    cfg_iss_key  = {$urandom, $urandom, $urandom, $urandom};
    cfg_local_ip = $urandom;
    repeat (300) @(posedge clk);
    timed_cmd(s, MST_CMD_OPEN, 0, 0, ISS_HASH_CYCLES);
    check_session(s, "hashed active open with a new key");
    host_cmd(s, MST_CMD_ABORT);

    // ARG still wins with bit 16 set, and takes no hash
    timed_cmd(s, MST_CMD_OPEN, 32'h0bad_cafe, 1, 0);
    check_session(s, "open with ARG");
    expect_eq("ISS from ARG", eng_iss, 32'h0bad_cafe);
    host_cmd(s, MST_CMD_ABORT);

    // Passive open: F at the command, M at the SYN. The tuple written after the command and a
    // refused open leave F alone.
    randomize_tuple(s);
    timed_cmd(s, MST_CMD_LISTEN, 0, 1, ISS_HASH_CYCLES);
    check_session(s, "hashed listen");
    randomize_tuple(s);
    timed_cmd(s, MST_CMD_LISTEN, 0, 0, ISS_HASH_CYCLES);
    check_session(s, "second listen refused");
    repeat (500) @(posedge clk);
    drive_seg(s, 32'h7000_0000, 0, F_SYN, 4000, 0);
    check_session(s, "SYN in hashed LISTEN");
    first_iss = m[s].iss;

    // Back to LISTEN: same F, later M
    drive_seg(s, 32'h7000_0001, 0, F_RST, 0, 0);
    check_session(s, "RST back to LISTEN");
    repeat (8 * TICK * 4) @(posedge clk);
    drive_seg(s, 32'h7100_0000, 0, F_SYN, 4000, 0);
    check_session(s, "SYN after a return to LISTEN");
    checks++;
    if (m[s].iss - first_iss < 8) begin
      errors++;
      $error("ISS after a return to LISTEN moved by %0d", m[s].iss - first_iss);
    end
    host_cmd(s, MST_CMD_ABORT);
    check_session(s, "hashed passive session aborted");

    // Opens against receive traffic of another session, so the command also waits for the
    // arbiter, with random tuples and keys
    establish_active(t, 32'h5000, 32'h6000);
    for (int i = 0; i < 40; i++) begin
      int code = $urandom_range(0, 1) ? MST_CMD_OPEN : MST_CMD_LISTEN;
      randomize_tuple(s);
      if ($urandom_range(0, 3) == 0) cfg_iss_key = {$urandom, $urandom, $urandom, $urandom};
      fork
        for (int k = 0; k < 6; k++) begin
          // One idle edge at least, so Verilator sees the valid drop between segments.
          drive_seg(t, peer_seq[t], 32'h5001, F_ACK, 4000, 0);
          repeat ($urandom_range(1, 3)) @(posedge clk);
        end
        begin
          repeat ($urandom_range(0, 6)) @(posedge clk);
          timed_cmd(s, code, $urandom, 0, ISS_HASH_CYCLES);
        end
      join
      if (code == MST_CMD_LISTEN) begin
        repeat ($urandom_range(0, 400)) @(posedge clk);
        drive_seg(s, $urandom, 0, F_SYN, 4000, 0);
      end
      check_session(s, $sformatf("random hashed open %0d", i));
      check_session(t, $sformatf("traffic beside hashed open %0d", i));
      host_cmd(s, MST_CMD_ABORT);
      check_session(s, $sformatf("random hashed open %0d aborted", i));
    end
    $display("ISS checks against the reference hash: %0d", iss_hash_checks);
  endtask

  // Reset while a command waits for its hash: no answer comes, and a command in the first
  // cycle after reset is taken.
  task automatic test_reset_mid_hash(int s);
    bit [31:0] rdata;
    bit err;
    for (int delay = 0; delay < 24; delay += 3) begin
      reg_req         <= 1'b1;
      reg_we          <= 1'b1;
      reg_addr        <= MST_REG_COMMAND;
      reg_wdata       <= MST_CMD_LISTEN | (s << 8);
      reg_wstrb       <= 4'hf;
      reg_sel_command <= 1'b1;
      @(posedge clk);
      reg_req         <= 1'b0;
      reg_sel_command <= 1'b0;
      repeat (delay) @(posedge clk);
      rst <= 1'b1;
      @(posedge clk);
      rst <= 1'b0;
      // The command below still reaches the first edge after reset.
      @(negedge clk);
      for (int i = 0; i < S; i++) begin
        int resets = m[i].resets;
        evt_seen[i] = 0;
        m[i] = empty_model;
        m[i].resets = resets;
      end
      got_rxc.delete();
      exp_rxc.delete();
      got_rsp.delete();
      exp_rsp.delete();
      randomize_tuple(s);
      host_cmd(s, MST_CMD_OPEN, 0, 0);
      check_session(s, $sformatf("hashed open after a reset %0d cycles into a hash", delay));
      host_cmd(s, MST_CMD_ABORT);
      repeat (40) begin
        @(posedge clk);
        checks++;
        if (command_reg_ack) begin
          errors++;
          $error("command answered after the reset that cut its hash");
        end
      end
    end
  endtask

  initial begin
    for (int s = 0; s < S; s++) begin
      tuple_peer_ip[s] = 32'h0a00_0000 + s;
      tuple_peer_port[s] = 16'd5000 + 16'(s);
      tuple_local_port[s] = 16'd40000 + 16'(s);
      cfg_quota[s] = 24'd65536;
      cfg_mss[s] = 16'd1460;
      cfg_ws[s] = 4'd15;
      cfg_ts[s] = 1'b0;
      snd_nxt[s] = 0;
      retx_rise[s] = -1;
      m[s] = empty_model;
    end
    cfg_quota[1] = 24'd1000000;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    test_active_open_and_data();
    test_pending_ack(1);
    test_fast_retransmit(1);
    test_rto(1);
    test_persist(1);
    test_delayed_ack(1);
    test_passive_open_and_close(2);
    test_peer_close(3);
    test_simultaneous_close(4);
    test_simultaneous_open(5);
    test_syn_retries(6);
    test_resets();
    test_reset_replies();
    test_old_ack();
    test_fin_hold(33);
    test_first_sample_rto(36);
    test_congestion_smss();
    test_event_rate(7);
    test_random(10, 600);
    test_sws_unscaled(11);
    test_sws_zero_window(12);
    test_sws_scaled(13);
    test_syn_data();
    test_syn_fin();
    test_closed_replies(46, 47);
    for (int i = 0; i < 4; i++) test_random_sws(56 + i, 150);
    test_keepalive(9);
    test_challenge_limit(44, 45);
    test_reset_mid_traffic(8);
    test_iss_hash(50, 51);
    test_reset_mid_hash(52);
    cack_window  = 0;
    cack_sent    = 0;
    cack_dropped = 0;
    expect_cack_counts("after reset");

    $display("decisions: %0d committed (%0d trimmed at the front), %0d dropped", commits, trims,
             drops);
    $display("reset replies %0d, ACKs below SND.UNA - MAX.SND.WND %0d", rst_replies, old_acks);
    $display("window updates %0d, SYN-ACK data commits %0d, view samples %0d", window_updates,
             syn_data_commits, watch_samples);
    expect_eq("view port watched", watch_samples > 1000, 1);
    if (errors == 0 && checks > 300) $display("PASS tcp_engine: %0d checks", checks);
    else $error("tcp_engine: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
