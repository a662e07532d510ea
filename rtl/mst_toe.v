// Top level of the 64-session TCP order-entry engine.
module mst_toe #(
    parameter integer SPEC_EN    = 1,
    parameter integer INSTR_EN   = 1,
    parameter integer N_SESSIONS = 64
) (
    input wire clk,
    input wire rst,
    input wire rst_bus,

    // 25GMII TRANSMIT
    output wire [63:0] m_mii_tx_data,
    output wire [ 7:0] m_mii_tx_ctrl,

    // 25GMII RECEIVE
    input wire [63:0] s_mii_rx_data,
    input wire [ 7:0] s_mii_rx_ctrl,

    // STRATEGY PORT
    input  wire        s_strat_valid,
    output wire        s_strat_ready,
    input  wire [ 1:0] s_strat_op,
    input  wire [ 1:0] s_strat_tag,
    input  wire [ 5:0] s_strat_session,
    input  wire [ 2:0] s_strat_template,
    input  wire [ 1:0] s_strat_field,
    input  wire [63:0] s_strat_value,
    input  wire        s_strat_commit,
    input  wire        s_strat_abort,

    output wire        m_strat_status_valid,
    output wire [ 1:0] m_strat_status_tag,
    output wire [15:0] m_strat_status_order_id,
    output wire [ 5:0] m_strat_status_session,
    output wire [ 3:0] m_strat_status_code,

    // AXI4-LITE SLAVE
    input  wire [19:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [19:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // AXI4 MASTER
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */  // one ID per direction, so responses match by order
    input  wire [  3:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    /* verilator lint_off UNUSEDSIGNAL */  // one ID per direction, so responses match by order
    input  wire [  3:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    output wire irq
);


  `include "mst_defs.vh"

  localparam integer SESSIONS = N_SESSIONS;
  localparam integer CTRL_REQ_W = SESSIONS * MST_CTRL_KINDS;
  localparam [2:0] AXI_SIZE_16 = 3'd4;
  localparam [1:0] AXI_BURST_INCR = 2'b01;

  // RESETS
  // Both resets are registered once, in a copy for each unit, before any logic sees them. The
  // whole block therefore enters and leaves each reset one edge after the port.
  localparam integer RST_REGS          = 0;
  localparam integer RST_MAC_TX        = 1;
  localparam integer RST_MAC_RX        = 2;
  localparam integer RST_RX_ENABLE     = 3;
  localparam integer RST_RX_PARSER     = 4;
  localparam integer RST_RST_REPLY     = 5;
  localparam integer RST_RX_REGS       = 6;
  localparam integer RST_RX_FIFO       = 7;
  localparam integer RST_TCP_ENGINE    = 8;
  localparam integer RST_SESSION_TABLE = 9;
  localparam integer RST_TMPL_STORE    = 10;
  localparam integer RST_ORDER_CTRL    = 11;
  localparam integer RST_PATCHER       = 12;
  localparam integer RST_TX_SCHED      = 13;
  localparam integer RST_FRAME_BUILDER = 14;
  localparam integer RST_SEQ_ACCT      = 15;
  localparam integer RST_RTX_BUF       = 16;
  localparam integer RST_SEND_MSS      = 17;
  localparam integer RST_HOST_COUNT    = 18;
  localparam integer RST_DMA           = 19;
  localparam integer RST_AXI_ISO       = 20;
  localparam integer RST_INSTR         = 21;
  localparam integer RST_COPIES        = (INSTR_EN != 0) ? 22 : 21;
  localparam integer BUS_REGS          = 0;
  localparam integer BUS_RX_FIFO       = 1;
  localparam integer BUS_RTX_BUF       = 2;
  localparam integer BUS_DMA           = 3;
  localparam integer BUS_AXI_ISO       = 4;
  localparam integer BUS_COPIES        = 5;

  wire [RST_COPIES-1:0] rst_copy;
  wire [BUS_COPIES-1:0] rst_bus_copy;

  mst_reset_copies #(
      .COPIES(RST_COPIES)
  ) u_rst_copies (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_copy)
  );

  mst_reset_copies #(
      .COPIES(BUS_COPIES)
  ) u_rst_bus_copies (
      .clk    (clk),
      .rst_in (rst_bus),
      .rst_out(rst_bus_copy)
  );

  // REGISTER BUS
  wire                  reg_req;
  wire                  reg_we;
  wire [          19:0] reg_addr;
  wire [          31:0] reg_wdata;
  wire [           3:0] reg_wstrb;
  wire                  reg_sel_arp;
  wire                  reg_sel_session;
  wire                  reg_sel_command;
  wire                  reg_sel_template;
  wire                  reg_sel_counter;
  wire                  reg_sel_trace;
  wire                  reg_sel_dma;
  wire                  reg_sel_rx;
  wire                  arp_reg_ack;
  wire [          31:0] arp_reg_rdata;
  wire                  arp_reg_err;
  wire                  session_reg_ack;
  wire [          31:0] session_reg_rdata;
  wire                  session_reg_err;
  wire                  command_reg_ack;
  wire [          31:0] command_reg_rdata;
  wire                  command_reg_err;
  wire                  template_reg_ack;
  wire [          31:0] template_reg_rdata;
  wire                  template_reg_err;
  wire                  counter_reg_ack;
  wire [          31:0] counter_reg_rdata;
  wire                  counter_reg_err;
  wire                  trace_reg_ack;
  wire [          31:0] trace_reg_rdata;
  wire                  trace_reg_err;
  wire                  dma_reg_ack;
  wire [          31:0] dma_reg_rdata;
  wire                  dma_reg_err;
  wire                  rx_reg_ack;
  wire [          31:0] rx_reg_rdata;
  wire                  rx_reg_err;

  // GLOBAL CONFIGURATION
  wire                  cfg_tx_enable;
  wire                  cfg_rx_enable;
  wire [          47:0] cfg_local_mac;
  wire [          31:0] cfg_local_ip;
  wire [         127:0] cfg_iss_key;
  wire [          15:0] cfg_tick_cycles;
  wire [          15:0] cfg_ts_prescale;
  wire [          31:0] cfg_rto_init;
  wire [          31:0] cfg_rto_min;
  wire [          31:0] cfg_rto_max;
  wire [          31:0] cfg_delack_ticks;
  wire [          31:0] cfg_keepalive_idle;
  wire [          31:0] cfg_msl_ticks;
  wire [           3:0] cfg_syn_retries;
  wire [           7:0] cfg_starve_limit;
  wire [          63:0] cycle_count;
  wire [          15:0] irq_cause;

  // MAC
  wire                  mtx_link_ready;
  wire                  mtx_next_lane4;
  /* verilator lint_off UNUSEDSIGNAL */  // first-word times are taken at the patch point
  wire                  mtx_sof_stb;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  mtx_eof_stb;
  wire                  mtx_eof_good;
  wire                  mrx_valid;
  wire [          63:0] mrx_data;
  wire [           7:0] mrx_keep;
  wire                  mrx_first;
  wire                  mrx_last;
  wire                  mrx_bad;

  // PARSER AND RX FIFO
  wire                  prs_arp_valid;
  wire [          31:0] prs_arp_ip;
  wire [          47:0] prs_arp_mac;
  wire                  prs_arp_req_valid;
  wire [          31:0] prs_arp_req_ip;
  wire [          47:0] prs_arp_req_mac;
  wire                  prs_sum_valid;
  wire                  prs_sum_ready;
  wire [           5:0] prs_sum_session;
  wire [          31:0] prs_sum_seq;
  wire [          31:0] prs_sum_ack;
  wire [           7:0] prs_sum_flags;
  wire [          15:0] prs_sum_wnd;
  wire [          10:0] prs_sum_len;
  wire                  prs_sum_mss_valid;
  wire [          15:0] prs_sum_mss;
  wire                  prs_sum_ws_valid;
  wire [           3:0] prs_sum_ws;
  wire                  prs_sum_ts_valid;
  wire [          31:0] prs_sum_tsval;
  wire [          31:0] prs_sum_tsecr;
  wire [           5:0] prs_sum_handle;
  wire                  prs_rxf_wr_valid;
  wire [           6:0] prs_rxf_wr_offset;
  wire [ MST_ROW_W-1:0] prs_rxf_wr_data;
  wire [           9:0] rxf_free_rows;
  wire                  prs_rxf_alloc_valid;
  wire [           6:0] prs_rxf_alloc_rows;
  wire                  rxf_slot_free;
  wire [           4:0] rxf_alloc_slot;
  wire                  prs_rxf_pub_valid;
  wire [           4:0] prs_rxf_pub_slot;
  wire                  prs_rxf_pub_keep;
  wire [           5:0] prs_rxf_pub_session;
  wire                  rxf_c2h_valid;
  wire                  rxf_c2h_ready;
  wire [         127:0] rxf_c2h_data;
  wire [          15:0] rxf_c2h_keep;
  wire                  rxf_c2h_last;
  wire [           5:0] rxf_c2h_session;
  wire [          10:0] rxf_c2h_len;
  wire [          31:0] rxf_c2h_seq;
  wire                  dma_rxf_release;

  // SESSION ENGINE
  wire                  eng_rxc_valid;
  wire [           5:0] eng_rxc_handle;
  wire                  eng_rxc_commit;
  wire [          10:0] eng_rxc_trim_front;
  wire [          10:0] eng_rxc_len;
  wire [          31:0] eng_rxc_seq;
  wire [           5:0] eng_stb_session;
  wire [CTRL_REQ_W-1:0] eng_ctrl_req;
  wire [  SESSIONS-1:0] eng_retx_req;
  wire [  SESSIONS-1:0] eng_sendable;
  wire [  SESSIONS-1:0] eng_closed;
  wire                  eng_reset_stb;
  wire [           5:0] eng_reset_session;
  wire                  eng_evt_valid;
  wire [           5:0] eng_evt_session;
  wire [           3:0] eng_evt_state;
  wire [          31:0] eng_rcv_nxt;
  wire [          15:0] eng_rcv_wnd;
  wire [          31:0] eng_ts_recent;
  wire                  eng_ts_on;
  wire [  SESSIONS-1:0] eng_ts_on_vec;
  wire [          31:0] eng_snd_una;
  wire [           3:0] eng_state;
  wire [          31:0] eng_iss;
  wire [          15:0] eng_mss;
  wire                  eng_snd_wscale_ok;
  wire                  eng_fin_sent;
  wire [  SESSIONS-1:0] eng_data_ok;
  wire                  sqa_ord_uw_idle;
  wire                  ord_blocked_valid;
  wire [           5:0] ord_blocked_session;
  wire                  eng_rst_reply;
  wire                  eng_rst_ack_form;
  wire [          31:0] eng_rst_seq;
  wire [           3:0] eng_st_state;
  wire [          31:0] eng_st_snd_una;
  wire [          31:0] eng_st_rcv_nxt;
  wire [          31:0] eng_st_snd_wnd;
  wire [          31:0] eng_st_cwnd;
  wire [          31:0] eng_st_srtt;
  wire [          31:0] eng_st_rto;
  wire [          31:0] ts_clock;
  wire                  tmr_tick;
  wire [          15:0] cfg_cack_limit;
  wire [          31:0] cfg_cack_interval;
  wire [          31:0] eng_cnt_cack_sent;
  wire [          31:0] eng_cnt_cack_dropped;
  wire                  eng_rsp_valid;
  wire [           5:0] eng_rsp_session;
  wire [          31:0] eng_rsp_peer_ip;
  wire [          15:0] eng_rsp_peer_port;
  wire [          15:0] eng_rsp_local_port;
  wire [          31:0] eng_rsp_seq;
  wire [          31:0] eng_rsp_ack;
  wire [           7:0] eng_rsp_flags;
  wire [          10:0] eng_rsp_len;

  // SESSION TABLE
  wire [           5:0] stb_status_session;
  wire [          23:0] stb_eng_quota;
  wire [          15:0] stb_eng_mss;
  wire [           3:0] stb_eng_wscale;
  wire                  stb_eng_ts_offer;
  wire [           5:0] eng_tuple_session;
  wire [          31:0] stb_tuple_peer_ip;
  wire [          15:0] stb_tuple_peer_port;
  wire [          15:0] stb_tuple_local_port;
  wire                  stb_cam_wr_valid;
  wire [           5:0] stb_cam_wr_index;
  wire                  stb_cam_wr_valid_bit;
  wire [          31:0] stb_cam_wr_peer_ip;
  wire [          15:0] stb_cam_wr_peer_port;
  wire [          15:0] stb_cam_wr_local_port;
  wire [          11:0] stb_cam_wr_vlan_id;
  wire [  SESSIONS-1:0] stb_spec_mode;
  wire [  SESSIONS-1:0] stb_vlan_on_vec;
  wire [SESSIONS*16-1:0] stb_vlan_tci_vec;
  wire [ SESSIONS*8-1:0] stb_hop_match;
  wire [           7:0] stb_arp_valid;
  wire [         383:0] stb_arp_mac;
  wire [          31:0] stb_local_ip;
  wire [          31:0] stb_peer_ip;
  wire [          15:0] stb_local_port;
  wire [          15:0] stb_peer_port;
  wire [          15:0] stb_ip_sum;
  wire [          15:0] stb_tcp_sum;
  wire [          15:0] stb_mss;
  wire [           3:0] stb_wscale;
  wire                  stb_ts_offer;

  // TEMPLATE STORE
  wire [ MST_ROW_W-1:0] tpl_rd_data;
  wire                  tpl_meta_valid;
  wire [           8:0] tpl_meta_len;
  wire [          15:0] tpl_meta_psum;
  wire [          15:0] tpl_meta_lsum;
  wire [           7:0] tpl_meta_fixsum;
  wire [           3:0] tpl_meta_fld_en;
  wire [           7:0] tpl_meta_fld_kind;
  wire [          31:0] tpl_meta_fld_off;
  wire [          19:0] tpl_meta_fld_width;
  wire [          15:0] tpl_meta_fld_scale;
  wire [         255:0] tpl_meta_fld_limit;
  wire                  tpl_meta_slot_en;
  wire [           7:0] tpl_meta_slot_off;
  wire [          15:0] tpl_meta_slot_value;
  wire                  tpl_meta_trl_en;
  wire [           7:0] tpl_meta_trl_off;

  // ORDER CONTROL
  wire                  ord_meta_rd_en;
  wire [           8:0] ord_meta_rd_addr;
  wire [           3:0] ord_tmpl_busy;
  wire [          35:0] ord_tmpl_index;
  wire                  ord_pending;
  wire                  ord_start;
  wire [           1:0] ord_start_tag;
  wire [           5:0] ord_start_session;
  wire [           2:0] ord_start_tmpl;
  wire [           8:0] ord_start_len;
  wire [          15:0] ord_start_psum;
  wire                  ord_start_lane4;
  wire [  SESSIONS-1:0] ord_busy;
  wire                  ord_evt_valid;
  wire [           2:0] ord_evt_kind;
  wire [           1:0] ord_evt_tag;
  wire [           5:0] ord_evt_session;
  wire [          15:0] ord_evt_order_id;
  wire [           3:0] ord_evt_status;
  wire [           2:0] ord_evt_template;
  wire [          23:0] ord_evt_arm_time;
  wire                  ord_fld_wr;
  wire [           1:0] ord_fld_tag;
  wire [           1:0] ord_fld_index;
  wire [          63:0] ord_fld_value;
  wire                  ord_open_req;
  wire [           1:0] ord_open_tag;
  wire [           5:0] ord_open_session;
  wire [          15:0] ord_open_order_id;
  wire [           3:0] ord_slot_commit;
  wire [           3:0] ord_slot_kill;

  // THROTTLE
  wire [          15:0] cfg_thr_tick_cycles;
  wire                  thr_wr_valid;
  wire [           5:0] thr_wr_session;
  wire [           1:0] thr_wr_sel;
  wire [          15:0] thr_wr_data;
  wire                  hsc_open_valid;
  wire [           5:0] hsc_open_session;
  wire [           5:0] thr_rd_session;
  wire                  thr_rd_en;
  wire                  thr_rd_host;
  wire [           9:0] thr_rd_burst;
  wire [          15:0] thr_rd_period;
  wire [           9:0] thr_rd_tokens;
  wire [  SESSIONS-1:0] thr_host_ok;
  wire                  sch_thr_take;
  wire [           5:0] sch_thr_take_session;
  wire                  sch_thr_return;
  wire                  sch_thr_spend;
  wire [  SESSIONS-1:0] sch_host_served;
  wire                  ins_evt_hold;

  // PATCHER
  wire [           3:0] pt_rc_busy;
  wire [           3:0] pt_rc_fail;
  wire                  pt_done_valid;
  wire [           1:0] pt_done_tag;
  wire                  pt_done_good;
  wire [           3:0] pt_done_code;
  wire [          63:0] pt_data;
  wire                  pt_abort;
  wire [          15:0] pt_payload_sum;

  // SCHEDULER
  wire                  sch_order_ok;
  wire                  sch_prep_stb;
  wire [           1:0] sch_prep_class;
  wire [           5:0] sch_prep_session;
  wire [           2:0] sch_prep_ctrl;
  wire                  sch_prep_arp_reply;
  wire                  sch_prep_rst_reply;
  wire                  sch_rsp_take;
  wire                  bld_rsp_done;
  wire                  rsp_pending;
  wire [          47:0] rsp_mac;
  wire                  rsp_vlan;
  wire [          15:0] rsp_tci;
  wire [          31:0] rsp_ip;
  wire [          15:0] rsp_peer_port;
  wire [          15:0] rsp_local_port;
  wire [          31:0] rsp_seq;
  wire [          31:0] rsp_ack;
  wire [           7:0] rsp_flags;
  wire [          15:0] rsp_ip_sum;
  wire [          15:0] rsp_tcp_sum;
  wire [          31:0] rsp_cnt_sent;
  wire [          31:0] rsp_cnt_dropped;
  wire [          15:0] cfg_rst_limit;
  wire [          31:0] cfg_rst_interval;
  wire                  sch_prep_cancel;
  wire                  sch_start;
  wire                  sch_start_lane4;
  wire                  sch_blk_valid;
  wire [           5:0] sch_blk_session;

  // FRAME BUILDER
  wire                  bld_prep_idle;
  wire                  bld_prep_ready;
  wire                  bld_prep_drop;
  wire                  bld_free;
  wire                  bld_arp_reply_pending;
  wire                  bld_blk_ready;
  wire                  bld_tpl_rd_req;
  wire                  bld_tpl_rd_en;
  wire [          11:0] bld_tpl_rd_addr;
  wire [           5:0] bld_stb_session;
  wire [           5:0] bld_eng_session;
  wire                  bld_valid;
  wire [          63:0] bld_data;
  wire [           7:0] bld_keep;
  wire                  bld_first;
  wire                  bld_last;
  wire                  bld_lane4;
  wire                  bld_order;
  wire [           1:0] bld_tag;
  wire [           6:0] bld_payload_pos;
  wire [           6:0] bld_csum_pos;
  wire [          15:0] bld_tcp_sum;
  wire                  bld_txe_valid;
  wire [           5:0] bld_txe_session;
  wire [           2:0] bld_txe_kind;
  wire [           2:0] bld_txe_ctrl;
  wire [           7:0] bld_txe_flags;
  wire [          31:0] bld_txe_seq;
  wire [          10:0] bld_txe_len;
  wire [          31:0] bld_txe_ack;
  wire [          15:0] bld_txe_wnd;
  wire [          31:0] bld_txe_tsval;
  wire                  bld_txe_good;
  wire [          15:0] bld_txe_psum;

  // SEQUENCE ACCOUNTING
  wire [           5:0] eng_sqa_session;
  wire                  eng_una_valid;
  wire [           5:0] eng_una_session;
  wire [          31:0] eng_una;
  wire [          31:0] eng_wnd;
  wire                  eng_snd_init_valid;
  wire [          31:0] eng_snd_init;
  wire                  eng_snd_bump_valid;
  wire [           5:0] eng_snd_bump_session;
  wire [           5:0] ord_uw_session;
  wire [           5:0] sch_uw_session;
  wire [           5:0] bld_sqa_session;
  wire [          16:0] sqa_ord_uw_bytes;
  wire [          16:0] sqa_sch_uw_bytes;
  wire                  sqa_sch_uw_idle;
  wire [          31:0] sqa_bld_snd_nxt;
  wire [          31:0] sqa_eng_snd_nxt;

  // RETRANSMIT BUFFER
  wire [          11:0] cfg_order_reserve;
  wire                  ord_rsv_req;
  wire [           1:0] ord_rsv_count;
  wire                  ord_rsv_release;
  wire [           3:0] ord_rsv_release_count;
  wire [           8:0] pt_payload_len;
  wire [           5:0] pt_session;
  wire [           5:0] sch_host_session;
  wire                  bld_seg_req;
  wire [           5:0] bld_seg_session;
  wire                  bld_seg_kind;
  wire                  bld_seg_start;
  wire                  bld_seg_cancel;
  wire                  bld_pay_start;
  wire [          10:0] bld_pay_handle;
  wire [          10:0] bld_pay_len;
  wire                  dma_seg_valid;
  wire [           5:0] dma_seg_session;
  wire [          10:0] dma_seg_len;
  wire [           7:0] dma_seg_flags;
  wire                  dma_dat_valid;
  wire [         127:0] dma_dat_data;
  wire                  dma_dat_last;
  wire                  dma_dat_error;
  wire                  rtb_rsv_ok;
  wire [  SESSIONS-1:0] rtb_host_pending;
  wire [  SESSIONS-1:0] rtb_host_behind;
  wire [          10:0] rtb_host_head_len;
  wire                  rtb_seg_ack;
  wire                  rtb_seg_found;
  wire [          31:0] rtb_seg_seq;
  wire [          10:0] rtb_seg_len;
  wire [          15:0] rtb_seg_psum;
  wire [           7:0] rtb_seg_flags;
  wire [          10:0] rtb_seg_handle;
  wire                  rtb_pay_valid;
  wire [          63:0] rtb_pay_data;
  wire                  rtb_pay_last;

  // DMA
  wire                  dma_seg_ready;
  wire                  dma_dat_ready;
  wire [           5:0] dma_mss_session;
  wire [          15:0] dma_mss_value;
  wire [          15:0] sms_st_mss;
  wire [          31:0] hsc_st_segments;
  wire [          31:0] hsc_st_bytes;
  wire [          31:0] hsc_st_descriptors;
  wire                  dma_desc_finish;
  wire [           5:0] dma_desc_session;
  wire                  eng_mss_wr_valid;
  wire [           5:0] eng_mss_wr_session;
  wire [          15:0] eng_mss_wr_mss;
  wire                  eng_mss_wr_ts;
  wire                  eng_mss_wr_open;
  wire                  dma_irq_rx;
  wire                  dma_irq_evt;
  wire                  dma_irq_error;
  wire                  bus_quiet;
  wire [           3:0] dma_axi_awid;
  wire [          63:0] dma_axi_awaddr;
  wire [           7:0] dma_axi_awlen;
  wire                  dma_axi_awvalid;
  wire                  dma_axi_awready;
  wire [         127:0] dma_axi_wdata;
  wire [          15:0] dma_axi_wstrb;
  wire                  dma_axi_wlast;
  wire                  dma_axi_wvalid;
  wire                  dma_axi_wready;
  wire [           1:0] dma_axi_bresp;
  wire                  dma_axi_bvalid;
  wire                  dma_axi_bready;
  wire [           3:0] dma_axi_arid;
  wire [          63:0] dma_axi_araddr;
  wire [           7:0] dma_axi_arlen;
  wire                  dma_axi_arvalid;
  wire                  dma_axi_arready;
  wire [         127:0] dma_axi_rdata;
  wire [           1:0] dma_axi_rresp;
  wire                  dma_axi_rlast;
  wire                  dma_axi_rvalid;
  wire                  dma_axi_rready;

  // INSTRUMENTATION
  wire                  ins_rec_valid;
  wire                  ins_rec_ready;
  wire [          15:0] ins_rec_order_id;
  wire [           5:0] ins_rec_session;
  wire [           2:0] ins_rec_template;
  wire [           3:0] ins_rec_status;
  wire [          63:0] ins_rec_arm_ts;
  wire [          63:0] ins_rec_first_ts;
  wire [          63:0] ins_rec_last_ts;

  // REGISTER FILE
  mst_axil_regs #(
      .SPEC_EN        (SPEC_EN),
      .INSTR_EN       (INSTR_EN),
      .N_SESSIONS     (N_SESSIONS),
      .COUNTER_PRESENT(INSTR_EN),
      .TRACE_PRESENT  (INSTR_EN)
  ) u_regs (
      .clk               (clk),
      .rst               (rst_copy[RST_REGS]),
      .rst_bus           (rst_bus_copy[BUS_REGS]),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .reg_req           (reg_req),
      .reg_we            (reg_we),
      .reg_addr          (reg_addr),
      .reg_wdata         (reg_wdata),
      .reg_wstrb         (reg_wstrb),
      .reg_sel_arp       (reg_sel_arp),
      .reg_sel_session   (reg_sel_session),
      .reg_sel_command   (reg_sel_command),
      .reg_sel_template  (reg_sel_template),
      .reg_sel_counter   (reg_sel_counter),
      .reg_sel_trace     (reg_sel_trace),
      .reg_sel_dma       (reg_sel_dma),
      .reg_sel_rx        (reg_sel_rx),
      .arp_reg_ack       (arp_reg_ack),
      .arp_reg_rdata     (arp_reg_rdata),
      .arp_reg_err       (arp_reg_err),
      .session_reg_ack   (session_reg_ack),
      .session_reg_rdata (session_reg_rdata),
      .session_reg_err   (session_reg_err),
      .command_reg_ack   (command_reg_ack),
      .command_reg_rdata (command_reg_rdata),
      .command_reg_err   (command_reg_err),
      .template_reg_ack  (template_reg_ack),
      .template_reg_rdata(template_reg_rdata),
      .template_reg_err  (template_reg_err),
      .counter_reg_ack   (counter_reg_ack),
      .counter_reg_rdata (counter_reg_rdata),
      .counter_reg_err   (counter_reg_err),
      .trace_reg_ack     (trace_reg_ack),
      .trace_reg_rdata   (trace_reg_rdata),
      .trace_reg_err     (trace_reg_err),
      .dma_reg_ack       (dma_reg_ack),
      .dma_reg_rdata     (dma_reg_rdata),
      .dma_reg_err       (dma_reg_err),
      .rx_reg_ack        (rx_reg_ack),
      .rx_reg_rdata      (rx_reg_rdata),
      .rx_reg_err        (rx_reg_err),
      .cfg_tx_enable     (cfg_tx_enable),
      .cfg_rx_enable     (cfg_rx_enable),
      .cfg_local_mac     (cfg_local_mac),
      .cfg_local_ip      (cfg_local_ip),
      .cfg_iss_key       (cfg_iss_key),
      .cfg_tick_cycles   (cfg_tick_cycles),
      .cfg_ts_prescale   (cfg_ts_prescale),
      .cfg_rto_init      (cfg_rto_init),
      .cfg_rto_min       (cfg_rto_min),
      .cfg_rto_max       (cfg_rto_max),
      .cfg_delack_ticks  (cfg_delack_ticks),
      .cfg_keepalive_idle(cfg_keepalive_idle),
      .cfg_msl_ticks     (cfg_msl_ticks),
      .cfg_syn_retries   (cfg_syn_retries),
      .cfg_starve_limit  (cfg_starve_limit),
      .cfg_order_reserve (cfg_order_reserve),
      .cfg_thr_tick_cycles(cfg_thr_tick_cycles),
      .cycle_count       (cycle_count),
      .irq_cause         (irq_cause),
      .irq               (irq)
  );

  // Causes 3 and up are reserved and read as zero.
  assign irq_cause = {13'd0, dma_irq_error, dma_irq_evt, dma_irq_rx};

  // MAC TRANSMIT
  mst_mac_tx u_mac_tx (
      .clk           (clk),
      .rst           (rst_copy[RST_MAC_TX]),
      .s_tx_valid    (bld_valid),
      .s_tx_data     (pt_data),
      .s_tx_keep     (bld_keep),
      .s_tx_first    (bld_first),
      .s_tx_last     (bld_last),
      .s_tx_lane4    (bld_lane4),
      .s_tx_abort    (pt_abort),
      .m_mii_tx_data (m_mii_tx_data),
      .m_mii_tx_ctrl (m_mii_tx_ctrl),
      .mtx_link_ready(mtx_link_ready),
      .mtx_next_lane4(mtx_next_lane4),
      .mtx_sof_stb   (mtx_sof_stb),
      .mtx_eof_stb   (mtx_eof_stb),
      .mtx_eof_good  (mtx_eof_good)
  );

  // The scheduler starts no frame while transmit is disabled. A frame already started runs out.
  wire link_ready = mtx_link_ready && cfg_tx_enable;

  // MAC RECEIVE
  mst_mac_rx u_mac_rx (
      .clk          (clk),
      .rst          (rst_copy[RST_MAC_RX]),
      .s_mii_rx_data(s_mii_rx_data),
      .s_mii_rx_ctrl(s_mii_rx_ctrl),
      .mrx_valid    (mrx_valid),
      .mrx_data     (mrx_data),
      .mrx_keep     (mrx_keep),
      .mrx_first    (mrx_first),
      .mrx_last     (mrx_last),
      .mrx_bad      (mrx_bad)
  );

  // RECEIVE ENABLE
  // The enable is sampled on the first word, so the parser only ever sees whole frames.
  reg  rx_frame_on_reg;
  wire rx_frame_on = mrx_first ? cfg_rx_enable : rx_frame_on_reg;
  wire rx_valid = mrx_valid && rx_frame_on;

  always @(posedge clk) begin
    if (rst_copy[RST_RX_ENABLE]) begin
      rx_frame_on_reg <= 1'b0;
    end else if (mrx_valid && mrx_first) begin
      rx_frame_on_reg <= cfg_rx_enable;
    end
  end

  // RECEIVE PARSER
  wire [          31:0] prs_cnt_frames;
  wire [          31:0] prs_cnt_runt;
  wire [          31:0] prs_cnt_bad;
  wire [          31:0] prs_cnt_dmac;
  wire [          31:0] prs_cnt_etype;
  wire [          31:0] prs_cnt_arp_reply;
  wire [          31:0] prs_cnt_arp_request;
  wire [          31:0] prs_cnt_arp_other;
  wire [          31:0] prs_cnt_ip_hdr;
  wire [          31:0] prs_cnt_ip_csum;
  wire [          31:0] prs_cnt_frag;
  wire [          31:0] prs_cnt_proto;
  wire [          31:0] prs_cnt_ip_dst;
  wire [          31:0] prs_cnt_tcp_hdr;
  wire [          31:0] prs_cnt_tcp_csum;
  wire [          31:0] prs_cnt_no_session;
  wire [          31:0] prs_cnt_vlan;
  wire [          31:0] prs_cnt_closed;
  wire                  prs_rsp_valid;
  wire [          47:0] prs_rsp_mac;
  wire                  prs_rsp_vlan;
  wire [          15:0] prs_rsp_tci;
  wire [          31:0] prs_rsp_ip;
  wire [          15:0] prs_rsp_peer_port;
  wire [          15:0] prs_rsp_local_port;
  wire [          31:0] prs_rsp_seq;
  wire [          31:0] prs_rsp_ack;
  wire [           7:0] prs_rsp_flags;
  wire [          10:0] prs_rsp_len;
  wire [          31:0] prs_cnt_fifo_full;
  wire [          31:0] prs_cnt_sum_full;
  wire [          31:0] prs_cnt_accepted;

  mst_rx_parser u_rx_parser (
      .clk                  (clk),
      .rst                  (rst_copy[RST_RX_PARSER]),
      .mrx_valid            (rx_valid),
      .mrx_data             (mrx_data),
      .mrx_keep             (mrx_keep),
      .mrx_first            (mrx_first),
      .mrx_last             (mrx_last),
      .mrx_bad              (mrx_bad),
      .cfg_local_mac        (cfg_local_mac),
      .cfg_local_ip         (cfg_local_ip),
      .stb_cam_wr_valid     (stb_cam_wr_valid),
      .stb_cam_wr_index     (stb_cam_wr_index),
      .stb_cam_wr_valid_bit (stb_cam_wr_valid_bit),
      .stb_cam_wr_peer_ip   (stb_cam_wr_peer_ip),
      .stb_cam_wr_peer_port (stb_cam_wr_peer_port),
      .stb_cam_wr_local_port(stb_cam_wr_local_port),
      .stb_cam_wr_vlan_id   (stb_cam_wr_vlan_id),
      .eng_closed           (eng_closed),
      .prs_arp_valid        (prs_arp_valid),
      .prs_arp_ip           (prs_arp_ip),
      .prs_arp_mac          (prs_arp_mac),
      .prs_arp_req_valid    (prs_arp_req_valid),
      .prs_arp_req_ip       (prs_arp_req_ip),
      .prs_arp_req_mac      (prs_arp_req_mac),
      .prs_sum_valid        (prs_sum_valid),
      .prs_sum_ready        (prs_sum_ready),
      .prs_sum_session      (prs_sum_session),
      .prs_sum_seq          (prs_sum_seq),
      .prs_sum_ack          (prs_sum_ack),
      .prs_sum_flags        (prs_sum_flags),
      .prs_sum_wnd          (prs_sum_wnd),
      .prs_sum_len          (prs_sum_len),
      .prs_sum_mss_valid    (prs_sum_mss_valid),
      .prs_sum_mss          (prs_sum_mss),
      .prs_sum_ws_valid     (prs_sum_ws_valid),
      .prs_sum_ws           (prs_sum_ws),
      .prs_sum_ts_valid     (prs_sum_ts_valid),
      .prs_sum_tsval        (prs_sum_tsval),
      .prs_sum_tsecr        (prs_sum_tsecr),
      .prs_sum_handle       (prs_sum_handle),
      .prs_rsp_valid        (prs_rsp_valid),
      .prs_rsp_mac          (prs_rsp_mac),
      .prs_rsp_vlan         (prs_rsp_vlan),
      .prs_rsp_tci          (prs_rsp_tci),
      .prs_rsp_ip           (prs_rsp_ip),
      .prs_rsp_peer_port    (prs_rsp_peer_port),
      .prs_rsp_local_port   (prs_rsp_local_port),
      .prs_rsp_seq          (prs_rsp_seq),
      .prs_rsp_ack          (prs_rsp_ack),
      .prs_rsp_flags        (prs_rsp_flags),
      .prs_rsp_len          (prs_rsp_len),
      .prs_rxf_wr_valid     (prs_rxf_wr_valid),
      .prs_rxf_wr_offset    (prs_rxf_wr_offset),
      .prs_rxf_wr_data      (prs_rxf_wr_data),
      .rxf_free_rows        (rxf_free_rows),
      .prs_rxf_alloc_valid  (prs_rxf_alloc_valid),
      .prs_rxf_alloc_rows   (prs_rxf_alloc_rows),
      .rxf_slot_free        (rxf_slot_free),
      .rxf_alloc_slot       (rxf_alloc_slot),
      .prs_rxf_pub_valid    (prs_rxf_pub_valid),
      .prs_rxf_pub_slot     (prs_rxf_pub_slot),
      .prs_rxf_pub_keep     (prs_rxf_pub_keep),
      .prs_rxf_pub_session  (prs_rxf_pub_session),
      .prs_cnt_frames       (prs_cnt_frames),
      .prs_cnt_runt         (prs_cnt_runt),
      .prs_cnt_bad          (prs_cnt_bad),
      .prs_cnt_dmac         (prs_cnt_dmac),
      .prs_cnt_etype        (prs_cnt_etype),
      .prs_cnt_arp_reply    (prs_cnt_arp_reply),
      .prs_cnt_arp_request  (prs_cnt_arp_request),
      .prs_cnt_arp_other    (prs_cnt_arp_other),
      .prs_cnt_ip_hdr       (prs_cnt_ip_hdr),
      .prs_cnt_ip_csum      (prs_cnt_ip_csum),
      .prs_cnt_frag         (prs_cnt_frag),
      .prs_cnt_proto        (prs_cnt_proto),
      .prs_cnt_ip_dst       (prs_cnt_ip_dst),
      .prs_cnt_tcp_hdr      (prs_cnt_tcp_hdr),
      .prs_cnt_tcp_csum     (prs_cnt_tcp_csum),
      .prs_cnt_no_session   (prs_cnt_no_session),
      .prs_cnt_vlan         (prs_cnt_vlan),
      .prs_cnt_closed       (prs_cnt_closed),
      .prs_cnt_fifo_full    (prs_cnt_fifo_full),
      .prs_cnt_sum_full     (prs_cnt_sum_full),
      .prs_cnt_accepted     (prs_cnt_accepted)
  );

  // RESET REPLIES
  mst_rst_reply #(
      .SESSIONS(SESSIONS)
  ) u_rst_reply (
      .clk               (clk),
      .rst               (rst_copy[RST_RST_REPLY]),
      .tick              (tmr_tick),
      .cfg_rst_limit     (cfg_rst_limit),
      .cfg_rst_interval  (cfg_rst_interval),
      .prs_rsp_valid     (prs_rsp_valid),
      .prs_rsp_mac       (prs_rsp_mac),
      .prs_rsp_vlan      (prs_rsp_vlan),
      .prs_rsp_tci       (prs_rsp_tci),
      .prs_rsp_ip        (prs_rsp_ip),
      .prs_rsp_peer_port (prs_rsp_peer_port),
      .prs_rsp_local_port(prs_rsp_local_port),
      .prs_rsp_seq       (prs_rsp_seq),
      .prs_rsp_ack       (prs_rsp_ack),
      .prs_rsp_flags     (prs_rsp_flags),
      .prs_rsp_len       (prs_rsp_len),
      .eng_rsp_valid     (eng_rsp_valid),
      .eng_rsp_session   (eng_rsp_session),
      .eng_rsp_peer_ip   (eng_rsp_peer_ip),
      .eng_rsp_peer_port (eng_rsp_peer_port),
      .eng_rsp_local_port(eng_rsp_local_port),
      .eng_rsp_seq       (eng_rsp_seq),
      .eng_rsp_ack       (eng_rsp_ack),
      .eng_rsp_flags     (eng_rsp_flags),
      .eng_rsp_len       (eng_rsp_len),
      .stb_vlan_on_vec   (stb_vlan_on_vec),
      .stb_vlan_tci_vec  (stb_vlan_tci_vec),
      .stb_hop_match     (stb_hop_match),
      .stb_arp_valid     (stb_arp_valid),
      .stb_arp_mac       (stb_arp_mac),
      .rsp_pending       (rsp_pending),
      .sch_rsp_take      (sch_rsp_take),
      .bld_rsp_done      (bld_rsp_done),
      .rsp_mac           (rsp_mac),
      .rsp_vlan          (rsp_vlan),
      .rsp_tci           (rsp_tci),
      .rsp_ip            (rsp_ip),
      .rsp_peer_port     (rsp_peer_port),
      .rsp_local_port    (rsp_local_port),
      .rsp_seq           (rsp_seq),
      .rsp_ack           (rsp_ack),
      .rsp_flags         (rsp_flags),
      .rsp_ip_sum        (rsp_ip_sum),
      .rsp_tcp_sum       (rsp_tcp_sum),
      .rsp_cnt_sent      (rsp_cnt_sent),
      .rsp_cnt_dropped   (rsp_cnt_dropped)
  );

  // RECEIVE REGISTERS
  mst_rx_regs u_rx_regs (
      .clk                 (clk),
      .rst                 (rst_copy[RST_RX_REGS]),
      .reg_req             (reg_req),
      .reg_we              (reg_we),
      .reg_addr            (reg_addr),
      .reg_wdata           (reg_wdata),
      .reg_wstrb           (reg_wstrb),
      .reg_sel_rx          (reg_sel_rx),
      .rx_reg_ack          (rx_reg_ack),
      .rx_reg_rdata        (rx_reg_rdata),
      .rx_reg_err          (rx_reg_err),
      .cfg_cack_limit      (cfg_cack_limit),
      .cfg_cack_interval   (cfg_cack_interval),
      .cfg_rst_limit       (cfg_rst_limit),
      .cfg_rst_interval    (cfg_rst_interval),
      .eng_cnt_cack_sent   (eng_cnt_cack_sent),
      .eng_cnt_cack_dropped(eng_cnt_cack_dropped),
      .rsp_cnt_sent        (rsp_cnt_sent),
      .rsp_cnt_dropped     (rsp_cnt_dropped),
      .prs_cnt_frames      (prs_cnt_frames),
      .prs_cnt_runt        (prs_cnt_runt),
      .prs_cnt_bad         (prs_cnt_bad),
      .prs_cnt_dmac        (prs_cnt_dmac),
      .prs_cnt_arp_reply   (prs_cnt_arp_reply),
      .prs_cnt_arp_request (prs_cnt_arp_request),
      .prs_cnt_arp_other   (prs_cnt_arp_other),
      .prs_cnt_etype       (prs_cnt_etype),
      .prs_cnt_ip_hdr      (prs_cnt_ip_hdr),
      .prs_cnt_ip_csum     (prs_cnt_ip_csum),
      .prs_cnt_frag        (prs_cnt_frag),
      .prs_cnt_proto       (prs_cnt_proto),
      .prs_cnt_ip_dst      (prs_cnt_ip_dst),
      .prs_cnt_tcp_hdr     (prs_cnt_tcp_hdr),
      .prs_cnt_tcp_csum    (prs_cnt_tcp_csum),
      .prs_cnt_no_session  (prs_cnt_no_session),
      .prs_cnt_vlan        (prs_cnt_vlan),
      .prs_cnt_closed      (prs_cnt_closed),
      .prs_cnt_fifo_full   (prs_cnt_fifo_full),
      .prs_cnt_sum_full    (prs_cnt_sum_full),
      .prs_cnt_accepted    (prs_cnt_accepted),
      .dma_rxf_release     (dma_rxf_release)
  );

  // RX FIFO
  mst_rx_fifo u_rx_fifo (
      .clk                (clk),
      .rst                (rst_copy[RST_RX_FIFO]),
      .rst_bus            (rst_bus_copy[BUS_RX_FIFO]),
      .prs_rxf_wr_valid   (prs_rxf_wr_valid),
      .prs_rxf_wr_offset  (prs_rxf_wr_offset),
      .prs_rxf_wr_data    (prs_rxf_wr_data),
      .rxf_free_rows      (rxf_free_rows),
      .prs_rxf_alloc_valid(prs_rxf_alloc_valid),
      .prs_rxf_alloc_rows (prs_rxf_alloc_rows),
      .rxf_slot_free      (rxf_slot_free),
      .rxf_alloc_slot     (rxf_alloc_slot),
      .prs_rxf_pub_valid  (prs_rxf_pub_valid),
      .prs_rxf_pub_slot   (prs_rxf_pub_slot),
      .prs_rxf_pub_keep   (prs_rxf_pub_keep),
      .prs_rxf_pub_session(prs_rxf_pub_session),
      .eng_rxc_valid      (eng_rxc_valid),
      .eng_rxc_handle     (eng_rxc_handle),
      .eng_rxc_commit     (eng_rxc_commit),
      .eng_rxc_trim_front (eng_rxc_trim_front),
      .eng_rxc_len        (eng_rxc_len),
      .eng_rxc_seq        (eng_rxc_seq),
      .rxf_c2h_valid      (rxf_c2h_valid),
      .rxf_c2h_ready      (rxf_c2h_ready),
      .rxf_c2h_data       (rxf_c2h_data),
      .rxf_c2h_keep       (rxf_c2h_keep),
      .rxf_c2h_last       (rxf_c2h_last),
      .rxf_c2h_session    (rxf_c2h_session),
      .rxf_c2h_len        (rxf_c2h_len),
      .rxf_c2h_seq        (rxf_c2h_seq),
      .dma_rxf_release    (dma_rxf_release)
  );

  // SESSION ENGINE
  mst_tcp_engine #(
      .SESSIONS(SESSIONS)
  ) u_tcp_engine (
      .clk                 (clk),
      .rst                 (rst_copy[RST_TCP_ENGINE]),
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
      .eng_tuple_session   (eng_tuple_session),
      .stb_tuple_peer_ip   (stb_tuple_peer_ip),
      .stb_tuple_peer_port (stb_tuple_peer_port),
      .stb_tuple_local_port(stb_tuple_local_port),
      .eng_stb_session     (eng_stb_session),
      .stb_eng_quota       (stb_eng_quota),
      .stb_eng_mss         (stb_eng_mss),
      .stb_eng_wscale      (stb_eng_wscale),
      .stb_eng_ts_offer    (stb_eng_ts_offer),
      .eng_sqa_session     (eng_sqa_session),
      .sqa_snd_nxt         (sqa_eng_snd_nxt),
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
      .eng_closed          (eng_closed),
      .eng_reset_stb       (eng_reset_stb),
      .eng_reset_session   (eng_reset_session),
      .ord_busy            (ord_busy),
      .rtb_host_pending    (rtb_host_pending),
      .eng_evt_valid       (eng_evt_valid),
      .eng_evt_session     (eng_evt_session),
      .eng_evt_state       (eng_evt_state),
      .eng_ts_on_vec       (eng_ts_on_vec),
      .bld_eng_session     (bld_eng_session),
      .eng_rcv_nxt         (eng_rcv_nxt),
      .eng_rcv_wnd         (eng_rcv_wnd),
      .eng_ts_recent       (eng_ts_recent),
      .eng_ts_on           (eng_ts_on),
      .eng_snd_una         (eng_snd_una),
      .eng_state           (eng_state),
      .eng_iss             (eng_iss),
      .eng_mss             (eng_mss),
      .eng_snd_wscale_ok   (eng_snd_wscale_ok),
      .eng_fin_sent        (eng_fin_sent),
      .eng_data_ok         (eng_data_ok),
      .eng_rst_reply       (eng_rst_reply),
      .eng_rst_ack_form    (eng_rst_ack_form),
      .eng_rst_seq         (eng_rst_seq),
      .eng_mss_wr_valid    (eng_mss_wr_valid),
      .eng_mss_wr_session  (eng_mss_wr_session),
      .eng_mss_wr_mss      (eng_mss_wr_mss),
      .eng_mss_wr_ts       (eng_mss_wr_ts),
      .eng_mss_wr_open     (eng_mss_wr_open),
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
      .ts_clock            (ts_clock),
      .tmr_tick            (tmr_tick)
  );

  // SESSION TABLE
  mst_session_table #(
      .SESSIONS(SESSIONS)
  ) u_session_table (
      .clk                  (clk),
      .rst                  (rst_copy[RST_SESSION_TABLE]),
      .cfg_local_ip         (cfg_local_ip),
      .reg_req              (reg_req),
      .reg_we               (reg_we),
      .reg_addr             (reg_addr),
      .reg_wdata            (reg_wdata),
      .reg_wstrb            (reg_wstrb),
      .reg_sel_session      (reg_sel_session),
      .reg_sel_arp          (reg_sel_arp),
      .session_reg_ack      (session_reg_ack),
      .session_reg_rdata    (session_reg_rdata),
      .session_reg_err      (session_reg_err),
      .arp_reg_ack          (arp_reg_ack),
      .arp_reg_rdata        (arp_reg_rdata),
      .arp_reg_err          (arp_reg_err),
      .eng_closed           (eng_closed),
      .stb_status_session   (stb_status_session),
      .eng_st_state         (eng_st_state),
      .eng_st_snd_una       (eng_st_snd_una),
      .eng_st_rcv_nxt       (eng_st_rcv_nxt),
      .eng_st_snd_wnd       (eng_st_snd_wnd),
      .eng_st_cwnd          (eng_st_cwnd),
      .eng_st_srtt          (eng_st_srtt),
      .eng_st_rto           (eng_st_rto),
      .sms_st_mss           (sms_st_mss),
      .hsc_st_segments      (hsc_st_segments),
      .hsc_st_bytes         (hsc_st_bytes),
      .hsc_st_descriptors   (hsc_st_descriptors),
      .eng_stb_session      (eng_stb_session),
      .stb_eng_quota        (stb_eng_quota),
      .stb_eng_mss          (stb_eng_mss),
      .stb_eng_wscale       (stb_eng_wscale),
      .stb_eng_ts_offer     (stb_eng_ts_offer),
      .eng_tuple_session    (eng_tuple_session),
      .stb_tuple_peer_ip    (stb_tuple_peer_ip),
      .stb_tuple_peer_port  (stb_tuple_peer_port),
      .stb_tuple_local_port (stb_tuple_local_port),
      .prs_arp_valid        (prs_arp_valid),
      .prs_arp_ip           (prs_arp_ip),
      .prs_arp_mac          (prs_arp_mac),
      .stb_cam_wr_valid     (stb_cam_wr_valid),
      .stb_cam_wr_index     (stb_cam_wr_index),
      .stb_cam_wr_valid_bit (stb_cam_wr_valid_bit),
      .stb_cam_wr_peer_ip   (stb_cam_wr_peer_ip),
      .stb_cam_wr_peer_port (stb_cam_wr_peer_port),
      .stb_cam_wr_local_port(stb_cam_wr_local_port),
      .stb_cam_wr_vlan_id   (stb_cam_wr_vlan_id),
      .stb_spec_mode        (stb_spec_mode),
      .stb_vlan_on_vec      (stb_vlan_on_vec),
      .stb_vlan_tci_vec     (stb_vlan_tci_vec),
      .stb_hop_match        (stb_hop_match),
      .stb_arp_valid        (stb_arp_valid),
      .stb_arp_mac          (stb_arp_mac),
      .bld_stb_session      (bld_stb_session),
      .stb_local_ip         (stb_local_ip),
      .stb_peer_ip          (stb_peer_ip),
      .stb_local_port       (stb_local_port),
      .stb_peer_port        (stb_peer_port),
      .stb_ip_sum           (stb_ip_sum),
      .stb_tcp_sum          (stb_tcp_sum),
      .stb_mss              (stb_mss),
      .stb_wscale           (stb_wscale),
      .stb_ts_offer         (stb_ts_offer),
      .thr_wr_valid         (thr_wr_valid),
      .thr_wr_session       (thr_wr_session),
      .thr_wr_sel           (thr_wr_sel),
      .thr_wr_data          (thr_wr_data),
      .thr_rd_session       (thr_rd_session),
      .thr_rd_en            (thr_rd_en),
      .thr_rd_host          (thr_rd_host),
      .thr_rd_burst         (thr_rd_burst),
      .thr_rd_period        (thr_rd_period),
      .thr_rd_tokens        (thr_rd_tokens)
  );

  // TEMPLATE STORE
  mst_tmpl_store u_tmpl_store (
      .clk                (clk),
      .rst                (rst_copy[RST_TMPL_STORE]),
      .reg_req            (reg_req),
      .reg_we             (reg_we),
      .reg_addr           (reg_addr),
      .reg_wdata          (reg_wdata),
      .reg_wstrb          (reg_wstrb),
      .reg_sel_template   (reg_sel_template),
      .template_reg_ack   (template_reg_ack),
      .template_reg_rdata (template_reg_rdata),
      .template_reg_err   (template_reg_err),
      .bld_tpl_rd_req     (bld_tpl_rd_req),
      .bld_tpl_rd_en      (bld_tpl_rd_en),
      .bld_tpl_rd_addr    (bld_tpl_rd_addr),
      .tpl_rd_data        (tpl_rd_data),
      .ord_meta_rd_en     (ord_meta_rd_en),
      .ord_meta_rd_addr   (ord_meta_rd_addr),
      .tpl_meta_valid     (tpl_meta_valid),
      .tpl_meta_len       (tpl_meta_len),
      .tpl_meta_psum      (tpl_meta_psum),
      .tpl_meta_lsum      (tpl_meta_lsum),
      .tpl_meta_fixsum    (tpl_meta_fixsum),
      .tpl_meta_fld_en    (tpl_meta_fld_en),
      .tpl_meta_fld_kind  (tpl_meta_fld_kind),
      .tpl_meta_fld_off   (tpl_meta_fld_off),
      .tpl_meta_fld_width (tpl_meta_fld_width),
      .tpl_meta_fld_scale (tpl_meta_fld_scale),
      .tpl_meta_fld_limit (tpl_meta_fld_limit),
      .tpl_meta_slot_en   (tpl_meta_slot_en),
      .tpl_meta_slot_off  (tpl_meta_slot_off),
      .tpl_meta_slot_value(tpl_meta_slot_value),
      .tpl_meta_trl_en    (tpl_meta_trl_en),
      .tpl_meta_trl_off   (tpl_meta_trl_off),
      .ord_tmpl_busy      (ord_tmpl_busy),
      .ord_tmpl_index     (ord_tmpl_index)
  );

  // ORDER CONTROL
  mst_order_ctrl #(
      .SPEC_EN (SPEC_EN),
      .INSTR_EN(INSTR_EN)
  ) u_order_ctrl (
      .clk                    (clk),
      .rst                    (rst_copy[RST_ORDER_CTRL]),
      .s_strat_valid          (s_strat_valid),
      .s_strat_ready          (s_strat_ready),
      .s_strat_op             (s_strat_op),
      .s_strat_tag            (s_strat_tag),
      .s_strat_session        (s_strat_session),
      .s_strat_template       (s_strat_template),
      .s_strat_field          (s_strat_field),
      .s_strat_value          (s_strat_value),
      .s_strat_commit         (s_strat_commit),
      .s_strat_abort          (s_strat_abort),
      .m_strat_status_valid   (m_strat_status_valid),
      .m_strat_status_tag     (m_strat_status_tag),
      .m_strat_status_order_id(m_strat_status_order_id),
      .m_strat_status_session (m_strat_status_session),
      .m_strat_status_code    (m_strat_status_code),
      .ord_meta_rd_en         (ord_meta_rd_en),
      .ord_meta_rd_addr       (ord_meta_rd_addr),
      .tpl_meta_valid         (tpl_meta_valid),
      .tpl_meta_len           (tpl_meta_len),
      .tpl_meta_psum          (tpl_meta_psum),
      .tpl_meta_fld_en        (tpl_meta_fld_en),
      .tpl_meta_fld_kind      (tpl_meta_fld_kind),
      .tpl_meta_slot_en       (tpl_meta_slot_en),
      .tpl_meta_trl_en        (tpl_meta_trl_en),
      .ord_tmpl_busy          (ord_tmpl_busy),
      .ord_tmpl_index         (ord_tmpl_index),
      .eng_sendable           (eng_sendable),
      .eng_data_ok            (eng_data_ok),
      .stb_spec_mode          (stb_spec_mode),
      .stb_vlan_on_vec        (stb_vlan_on_vec),
      .eng_reset_stb          (eng_reset_stb),
      .eng_reset_session      (eng_reset_session),
      .ord_uw_session         (ord_uw_session),
      .sqa_uw_bytes           (sqa_ord_uw_bytes),
      .sqa_uw_idle            (sqa_ord_uw_idle),
      .ord_blocked_valid      (ord_blocked_valid),
      .ord_blocked_session    (ord_blocked_session),
      .eng_una_valid          (eng_una_valid),
      .eng_una_session        (eng_una_session),
      .ord_rsv_req            (ord_rsv_req),
      .ord_rsv_count          (ord_rsv_count),
      .rtb_rsv_ok             (rtb_rsv_ok),
      .ord_rsv_release        (ord_rsv_release),
      .ord_rsv_release_count  (ord_rsv_release_count),
      .sch_order_ok           (sch_order_ok),
      .mtx_next_lane4         (mtx_next_lane4),
      .ord_pending            (ord_pending),
      .ord_start              (ord_start),
      .ord_start_tag          (ord_start_tag),
      .ord_start_session      (ord_start_session),
      .ord_start_tmpl         (ord_start_tmpl),
      .ord_start_len          (ord_start_len),
      .ord_start_psum         (ord_start_psum),
      .ord_start_lane4        (ord_start_lane4),
      .ord_busy               (ord_busy),
      .ord_evt_valid          (ord_evt_valid),
      .ord_evt_kind           (ord_evt_kind),
      .ord_evt_tag            (ord_evt_tag),
      .ord_evt_session        (ord_evt_session),
      .ord_evt_order_id       (ord_evt_order_id),
      .ord_evt_status         (ord_evt_status),
      .ord_evt_template       (ord_evt_template),
      .ord_evt_arm_time       (ord_evt_arm_time),
      .cycle_count_low        (cycle_count[23:0]),
      .ord_fld_wr             (ord_fld_wr),
      .ord_fld_tag            (ord_fld_tag),
      .ord_fld_index          (ord_fld_index),
      .ord_fld_value          (ord_fld_value),
      .ord_open_req           (ord_open_req),
      .ord_open_tag           (ord_open_tag),
      .ord_open_session       (ord_open_session),
      .ord_open_order_id      (ord_open_order_id),
      .ord_slot_commit        (ord_slot_commit),
      .ord_slot_kill          (ord_slot_kill),
      .pt_rc_busy             (pt_rc_busy),
      .pt_rc_fail             (pt_rc_fail),
      .pt_done_valid          (pt_done_valid),
      .pt_done_tag            (pt_done_tag),
      .pt_done_good           (pt_done_good),
      .pt_done_code           (pt_done_code),
      .cfg_thr_tick_cycles    (cfg_thr_tick_cycles),
      .thr_wr_valid           (thr_wr_valid),
      .thr_wr_session         (thr_wr_session),
      .thr_wr_sel             (thr_wr_sel),
      .thr_wr_data            (thr_wr_data),
      .thr_open_valid         (hsc_open_valid),
      .thr_open_session       (hsc_open_session),
      .thr_rd_session         (thr_rd_session),
      .thr_rd_en              (thr_rd_en),
      .thr_rd_host            (thr_rd_host),
      .thr_rd_burst           (thr_rd_burst),
      .thr_rd_period          (thr_rd_period),
      .thr_rd_tokens          (thr_rd_tokens),
      .rtb_host_pending       (rtb_host_pending),
      .rtb_host_behind        (rtb_host_behind),
      .thr_host_ok            (thr_host_ok),
      .sch_thr_take           (sch_thr_take),
      .sch_thr_take_session   (sch_thr_take_session),
      .sch_thr_return         (sch_thr_return),
      .sch_thr_spend          (sch_thr_spend),
      .sch_host_served        (sch_host_served),
      .ins_evt_hold           (ins_evt_hold)
  );

  // PATCHER
  mst_patcher #(
      .SPEC_EN(SPEC_EN)
  ) u_patcher (
      .clk                (clk),
      .rst                (rst_copy[RST_PATCHER]),
      .ord_fld_wr         (ord_fld_wr),
      .ord_fld_tag        (ord_fld_tag),
      .ord_fld_index      (ord_fld_index),
      .ord_fld_value      (ord_fld_value),
      .ord_open_req       (ord_open_req),
      .rtb_rsv_ok         (rtb_rsv_ok),
      .ord_open_tag       (ord_open_tag),
      .ord_open_session   (ord_open_session),
      .tpl_meta_len       (tpl_meta_len),
      .tpl_meta_psum      (tpl_meta_psum),
      .tpl_meta_lsum      (tpl_meta_lsum),
      .tpl_meta_fixsum    (tpl_meta_fixsum),
      .tpl_meta_fld_en    (tpl_meta_fld_en),
      .tpl_meta_fld_kind  (tpl_meta_fld_kind),
      .tpl_meta_fld_off   (tpl_meta_fld_off),
      .tpl_meta_fld_width (tpl_meta_fld_width),
      .tpl_meta_fld_scale (tpl_meta_fld_scale),
      .tpl_meta_fld_limit (tpl_meta_fld_limit),
      .tpl_meta_slot_en   (tpl_meta_slot_en),
      .tpl_meta_slot_off  (tpl_meta_slot_off),
      .tpl_meta_slot_value(tpl_meta_slot_value),
      .tpl_meta_trl_en    (tpl_meta_trl_en),
      .tpl_meta_trl_off   (tpl_meta_trl_off),
      .ord_start          (ord_start),
      .ord_start_tag      (ord_start_tag),
      .ord_slot_commit    (ord_slot_commit),
      .ord_slot_kill      (ord_slot_kill),
      .pt_rc_busy         (pt_rc_busy),
      .pt_rc_fail         (pt_rc_fail),
      .pt_done_valid      (pt_done_valid),
      .pt_done_tag        (pt_done_tag),
      .pt_done_good       (pt_done_good),
      .pt_done_code       (pt_done_code),
      .bld_valid          (bld_valid),
      .bld_data           (bld_data),
      .bld_first          (bld_first),
      .bld_last           (bld_last),
      .bld_order          (bld_order),
      .bld_tag            (bld_tag),
      .bld_payload_pos    (bld_payload_pos),
      .bld_csum_pos       (bld_csum_pos),
      .bld_tcp_sum        (bld_tcp_sum),
      .pt_data            (pt_data),
      .pt_abort           (pt_abort),
      .pt_payload_sum     (pt_payload_sum),
      .pt_payload_len     (pt_payload_len),
      .pt_session         (pt_session)
  );

  // TRANSMIT SCHEDULER
  mst_tx_sched u_tx_sched (
      .clk                  (clk),
      .rst                  (rst_copy[RST_TX_SCHED]),
      .cfg_starve_limit     (cfg_starve_limit),
      .ord_pending          (ord_pending),
      .ord_start            (ord_start),
      .ord_busy             (ord_busy),
      .ord_blocked_valid    (ord_blocked_valid),
      .ord_blocked_session  (ord_blocked_session),
      .sch_order_ok         (sch_order_ok),
      .eng_ctrl_req         (eng_ctrl_req),
      .eng_retx_req         (eng_retx_req),
      .eng_una_valid        (eng_una_valid),
      .eng_una_session      (eng_una_session),
      .rtb_host_pending     (rtb_host_pending),
      .sch_host_session     (sch_host_session),
      .rtb_host_head_len    (rtb_host_head_len),
      .thr_host_ok          (thr_host_ok),
      .sch_thr_take         (sch_thr_take),
      .sch_thr_take_session (sch_thr_take_session),
      .sch_thr_return       (sch_thr_return),
      .sch_thr_spend        (sch_thr_spend),
      .sch_host_served      (sch_host_served),
      .sch_uw_session       (sch_uw_session),
      .sqa_uw_bytes         (sqa_sch_uw_bytes),
      .sqa_uw_idle          (sqa_sch_uw_idle),
      .mtx_link_ready       (link_ready),
      .mtx_next_lane4       (mtx_next_lane4),
      .sch_prep_stb         (sch_prep_stb),
      .sch_prep_class       (sch_prep_class),
      .sch_prep_session     (sch_prep_session),
      .sch_prep_ctrl        (sch_prep_ctrl),
      .sch_prep_arp_reply   (sch_prep_arp_reply),
      .sch_prep_rst_reply   (sch_prep_rst_reply),
      .sch_prep_cancel      (sch_prep_cancel),
      .sch_start            (sch_start),
      .sch_start_lane4      (sch_start_lane4),
      .bld_prep_idle        (bld_prep_idle),
      .bld_prep_ready       (bld_prep_ready),
      .bld_prep_drop        (bld_prep_drop),
      .bld_free             (bld_free),
      .bld_arp_reply_pending(bld_arp_reply_pending),
      .rsp_pending          (rsp_pending),
      .sch_rsp_take         (sch_rsp_take),
      .sch_blk_valid        (sch_blk_valid),
      .sch_blk_session      (sch_blk_session),
      .bld_blk_ready        (bld_blk_ready),
      .bld_txe_valid        (bld_txe_valid),
      .bld_txe_session      (bld_txe_session),
      .bld_txe_kind         (bld_txe_kind),
      .bld_txe_ctrl         (bld_txe_ctrl)
  );

  // FRAME BUILDER
  mst_frame_builder u_frame_builder (
      .clk                  (clk),
      .rst                  (rst_copy[RST_FRAME_BUILDER]),
      .ts_clock             (ts_clock),
      .ord_start            (ord_start),
      .ord_start_tag        (ord_start_tag),
      .ord_start_session    (ord_start_session),
      .ord_start_tmpl       (ord_start_tmpl),
      .ord_start_len        (ord_start_len),
      .ord_start_psum       (ord_start_psum),
      .ord_start_lane4      (ord_start_lane4),
      .sch_prep_stb         (sch_prep_stb),
      .sch_prep_class       (sch_prep_class),
      .sch_prep_session     (sch_prep_session),
      .sch_prep_ctrl        (sch_prep_ctrl),
      .sch_prep_arp_reply   (sch_prep_arp_reply),
      .sch_prep_rst_reply   (sch_prep_rst_reply),
      .sch_prep_cancel      (sch_prep_cancel),
      .sch_start            (sch_start),
      .sch_start_lane4      (sch_start_lane4),
      .bld_prep_idle        (bld_prep_idle),
      .bld_prep_ready       (bld_prep_ready),
      .bld_prep_drop        (bld_prep_drop),
      .bld_free             (bld_free),
      .bld_arp_reply_pending(bld_arp_reply_pending),
      .sch_blk_valid        (sch_blk_valid),
      .sch_blk_session      (sch_blk_session),
      .bld_blk_ready        (bld_blk_ready),
      .bld_tpl_rd_req       (bld_tpl_rd_req),
      .bld_tpl_rd_en        (bld_tpl_rd_en),
      .bld_tpl_rd_addr      (bld_tpl_rd_addr),
      .tpl_rd_data          (tpl_rd_data),
      .bld_sqa_session      (bld_sqa_session),
      .sqa_snd_nxt          (sqa_bld_snd_nxt),
      .cfg_local_mac        (cfg_local_mac),
      .stb_vlan_on_vec      (stb_vlan_on_vec),
      .stb_vlan_tci_vec     (stb_vlan_tci_vec),
      .stb_hop_match        (stb_hop_match),
      .stb_arp_valid        (stb_arp_valid),
      .stb_arp_mac          (stb_arp_mac),
      .eng_ts_on_vec        (eng_ts_on_vec),
      .bld_stb_session      (bld_stb_session),
      .stb_local_ip         (stb_local_ip),
      .stb_peer_ip          (stb_peer_ip),
      .stb_local_port       (stb_local_port),
      .stb_peer_port        (stb_peer_port),
      .stb_ip_sum           (stb_ip_sum),
      .stb_tcp_sum          (stb_tcp_sum),
      .stb_mss              (stb_mss),
      .stb_wscale           (stb_wscale),
      .stb_ts_offer         (stb_ts_offer),
      .bld_eng_session      (bld_eng_session),
      .eng_rcv_nxt          (eng_rcv_nxt),
      .eng_rcv_wnd          (eng_rcv_wnd),
      .eng_ts_recent        (eng_ts_recent),
      .eng_ts_on            (eng_ts_on),
      .eng_snd_una          (eng_snd_una),
      .eng_state            (eng_state),
      .eng_iss              (eng_iss),
      .eng_mss              (eng_mss),
      .eng_snd_wscale_ok    (eng_snd_wscale_ok),
      .eng_fin_sent         (eng_fin_sent),
      .eng_rst_reply        (eng_rst_reply),
      .eng_rst_ack_form     (eng_rst_ack_form),
      .eng_rst_seq          (eng_rst_seq),
      .bld_seg_req          (bld_seg_req),
      .bld_seg_session      (bld_seg_session),
      .bld_seg_kind         (bld_seg_kind),
      .rtb_seg_ack          (rtb_seg_ack),
      .rtb_seg_found        (rtb_seg_found),
      .rtb_seg_seq          (rtb_seg_seq),
      .rtb_seg_len          (rtb_seg_len),
      .rtb_seg_psum         (rtb_seg_psum),
      .rtb_seg_flags        (rtb_seg_flags),
      .rtb_seg_handle       (rtb_seg_handle),
      .bld_seg_start        (bld_seg_start),
      .bld_seg_cancel       (bld_seg_cancel),
      .bld_pay_start        (bld_pay_start),
      .bld_pay_handle       (bld_pay_handle),
      .bld_pay_len          (bld_pay_len),
      .rtb_pay_valid        (rtb_pay_valid),
      .rtb_pay_data         (rtb_pay_data),
      .rtb_pay_last         (rtb_pay_last),
      .rsp_mac              (rsp_mac),
      .rsp_vlan             (rsp_vlan),
      .rsp_tci              (rsp_tci),
      .rsp_ip               (rsp_ip),
      .rsp_peer_port        (rsp_peer_port),
      .rsp_local_port       (rsp_local_port),
      .rsp_seq              (rsp_seq),
      .rsp_ack              (rsp_ack),
      .rsp_flags            (rsp_flags),
      .rsp_ip_sum           (rsp_ip_sum),
      .rsp_tcp_sum          (rsp_tcp_sum),
      .bld_rsp_done         (bld_rsp_done),
      .prs_arp_req_valid    (prs_arp_req_valid),
      .prs_arp_req_session  (6'd0),
      .prs_arp_req_ip       (prs_arp_req_ip),
      .prs_arp_req_mac      (prs_arp_req_mac),
      .bld_valid            (bld_valid),
      .bld_data             (bld_data),
      .bld_keep             (bld_keep),
      .bld_first            (bld_first),
      .bld_last             (bld_last),
      .bld_lane4            (bld_lane4),
      .bld_order            (bld_order),
      .bld_tag              (bld_tag),
      .bld_payload_pos      (bld_payload_pos),
      .bld_csum_pos         (bld_csum_pos),
      .bld_tcp_sum          (bld_tcp_sum),
      // The patch point adds no register, so the builder sees its own valid and last there.
      .pt_valid             (bld_valid),
      .pt_last              (bld_last),
      .pt_abort             (pt_abort),
      .pt_payload_sum       (pt_payload_sum),
      .bld_txe_valid        (bld_txe_valid),
      .bld_txe_session      (bld_txe_session),
      .bld_txe_kind         (bld_txe_kind),
      .bld_txe_ctrl         (bld_txe_ctrl),
      .bld_txe_flags        (bld_txe_flags),
      .bld_txe_seq          (bld_txe_seq),
      .bld_txe_len          (bld_txe_len),
      .bld_txe_ack          (bld_txe_ack),
      .bld_txe_wnd          (bld_txe_wnd),
      .bld_txe_tsval        (bld_txe_tsval),
      .bld_txe_good         (bld_txe_good),
      .bld_txe_psum         (bld_txe_psum)
  );

  // SEQUENCE ACCOUNTING
  mst_seq_acct #(
      .SESSIONS(SESSIONS)
  ) u_seq_acct (
      .clk                 (clk),
      .rst                 (rst_copy[RST_SEQ_ACCT]),
      .eng_una_valid       (eng_una_valid),
      .eng_una_session     (eng_una_session),
      .eng_una             (eng_una),
      .eng_wnd             (eng_wnd),
      .eng_snd_init_valid  (eng_snd_init_valid),
      .eng_snd_init        (eng_snd_init),
      .eng_snd_bump_valid  (eng_snd_bump_valid),
      .eng_snd_bump_session(eng_snd_bump_session),
      .eng_reset_stb       (eng_reset_stb),
      .eng_reset_session   (eng_reset_session),
      .bld_txe_valid       (bld_txe_valid),
      .bld_txe_session     (bld_txe_session),
      .bld_txe_kind        (bld_txe_kind),
      .bld_txe_len         (bld_txe_len),
      .bld_txe_good        (bld_txe_good),
      .ord_uw_session      (ord_uw_session),
      .sqa_uw_bytes        (sqa_ord_uw_bytes),
      .sqa_uw_idle         (sqa_ord_uw_idle),
      .sch_uw_session      (sch_uw_session),
      .sqa_uw_bytes_sch    (sqa_sch_uw_bytes),
      .sqa_uw_idle_sch     (sqa_sch_uw_idle),
      .bld_sqa_session     (bld_sqa_session),
      .sqa_snd_nxt         (sqa_bld_snd_nxt),
      .eng_sqa_session     (eng_sqa_session),
      .sqa_eng_snd_nxt     (sqa_eng_snd_nxt)
  );

  // RETRANSMIT BUFFER
  mst_rtx_buf #(
      .SESSIONS(SESSIONS)
  ) u_rtx_buf (
      .clk(clk),
      .rst(rst_copy[RST_RTX_BUF]),
      .rst_bus(rst_bus_copy[BUS_RTX_BUF]),
      .cfg_order_reserve(cfg_order_reserve),
      .ord_rsv_req(ord_rsv_req),
      .ord_rsv_count(ord_rsv_count),
      .rtb_rsv_ok(rtb_rsv_ok),
      .ord_rsv_release(ord_rsv_release),
      .ord_rsv_release_count(ord_rsv_release_count),
      .pt_valid(bld_valid),
      .pt_data(pt_data),
      .pt_keep(bld_keep),
      .pt_first(bld_first),
      .pt_last(bld_last),
      .pt_abort(pt_abort),
      .pt_copy(bld_order),
      .pt_payload_pos(bld_payload_pos),
      .pt_payload_len(pt_payload_len),
      .pt_tag(bld_tag),
      .pt_session(pt_session),
      .pt_payload_sum(pt_payload_sum),
      .bld_txe_valid(bld_txe_valid),
      .bld_txe_session(bld_txe_session),
      .bld_txe_kind(bld_txe_kind),
      .bld_txe_flags(bld_txe_flags),
      .bld_txe_seq(bld_txe_seq),
      .bld_txe_good(bld_txe_good),
      .eng_una_valid(eng_una_valid),
      .eng_una_session(eng_una_session),
      .eng_una(eng_una),
      .eng_reset_stb(eng_reset_stb),
      .eng_reset_session(eng_reset_session),
      .dma_seg_valid(dma_seg_valid),
      .dma_seg_ready(dma_seg_ready),
      .dma_seg_session(dma_seg_session),
      .dma_seg_len(dma_seg_len),
      .dma_seg_flags(dma_seg_flags),
      .dma_dat_valid(dma_dat_valid),
      .dma_dat_ready(dma_dat_ready),
      .dma_dat_data(dma_dat_data),
      .dma_dat_last(dma_dat_last),
      .dma_dat_error(dma_dat_error),
      .rtb_host_pending(rtb_host_pending),
      .rtb_host_behind(rtb_host_behind),
      .sch_host_session(sch_host_session),
      .rtb_host_head_len(rtb_host_head_len),
      .bld_seg_req(bld_seg_req),
      .bld_seg_session(bld_seg_session),
      .bld_seg_kind(bld_seg_kind),
      .rtb_seg_ack(rtb_seg_ack),
      .rtb_seg_found(rtb_seg_found),
      .rtb_seg_seq(rtb_seg_seq),
      .rtb_seg_len(rtb_seg_len),
      .rtb_seg_psum(rtb_seg_psum),
      .rtb_seg_flags(rtb_seg_flags),
      .rtb_seg_handle(rtb_seg_handle),
      .bld_seg_start(bld_seg_start),
      .bld_seg_cancel(bld_seg_cancel),
      .bld_pay_start(bld_pay_start),
      .bld_pay_handle(bld_pay_handle),
      .bld_pay_len(bld_pay_len),
      .rtb_pay_valid(rtb_pay_valid),
      .rtb_pay_data(rtb_pay_data),
      .rtb_pay_last(rtb_pay_last)
  );


  // SEND MSS
  mst_send_mss #(
      .SESSIONS(SESSIONS)
  ) u_send_mss (
      .clk               (clk),
      .rst               (rst_copy[RST_SEND_MSS]),
      .eng_mss_wr_valid  (eng_mss_wr_valid),
      .eng_mss_wr_session(eng_mss_wr_session),
      .eng_mss_wr_mss    (eng_mss_wr_mss),
      .eng_mss_wr_ts     (eng_mss_wr_ts),
      .eng_mss_wr_open   (eng_mss_wr_open),
      .dma_mss_session   (dma_mss_session),
      .dma_mss_value     (dma_mss_value),
      .stb_status_session(stb_status_session),
      .sms_st_mss        (sms_st_mss)
  );

  // HOST SEGMENT COUNTS
  mst_host_count #(
      .SESSIONS(SESSIONS)
  ) u_host_count (
      .clk               (clk),
      .rst               (rst_copy[RST_HOST_COUNT]),
      .dma_seg_valid     (dma_seg_valid),
      .dma_seg_ready     (dma_seg_ready),
      .dma_seg_session   (dma_seg_session),
      .dma_seg_len       (dma_seg_len),
      .dma_dat_valid     (dma_dat_valid),
      .dma_dat_ready     (dma_dat_ready),
      .dma_dat_last      (dma_dat_last),
      .dma_dat_error     (dma_dat_error),
      .dma_desc_finish   (dma_desc_finish),
      .dma_desc_session  (dma_desc_session),
      .eng_reset_stb     (eng_reset_stb),
      .eng_reset_session (eng_reset_session),
      .reg_req           (reg_req),
      .reg_we            (reg_we),
      .reg_addr          (reg_addr),
      .reg_wdata         (reg_wdata),
      .reg_sel_command   (reg_sel_command),
      .command_reg_ack   (command_reg_ack),
      .command_reg_err   (command_reg_err),
      .stb_status_session(stb_status_session),
      .hsc_st_segments   (hsc_st_segments),
      .hsc_st_bytes      (hsc_st_bytes),
      .hsc_st_descriptors(hsc_st_descriptors),
      .hsc_open_valid    (hsc_open_valid),
      .hsc_open_session  (hsc_open_session)
  );

  // DMA
  mst_dma #(
      .SESSIONS(SESSIONS)
  ) u_dma (
      .clk             (clk),
      .rst             (rst_copy[RST_DMA]),
      .rst_bus         (rst_bus_copy[BUS_DMA]),
      .reg_req         (reg_req),
      .reg_we          (reg_we),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_wstrb       (reg_wstrb),
      .reg_sel_dma     (reg_sel_dma),
      .dma_reg_ack     (dma_reg_ack),
      .dma_reg_rdata   (dma_reg_rdata),
      .dma_reg_err     (dma_reg_err),
      .m_axi_awid      (dma_axi_awid),
      .m_axi_awaddr    (dma_axi_awaddr),
      .m_axi_awlen     (dma_axi_awlen),
      .m_axi_awvalid   (dma_axi_awvalid),
      .m_axi_awready   (dma_axi_awready),
      .m_axi_wdata     (dma_axi_wdata),
      .m_axi_wstrb     (dma_axi_wstrb),
      .m_axi_wlast     (dma_axi_wlast),
      .m_axi_wvalid    (dma_axi_wvalid),
      .m_axi_wready    (dma_axi_wready),
      .m_axi_bresp     (dma_axi_bresp),
      .m_axi_bvalid    (dma_axi_bvalid),
      .m_axi_bready    (dma_axi_bready),
      .m_axi_arid      (dma_axi_arid),
      .m_axi_araddr    (dma_axi_araddr),
      .m_axi_arlen     (dma_axi_arlen),
      .m_axi_arvalid   (dma_axi_arvalid),
      .m_axi_arready   (dma_axi_arready),
      .m_axi_rdata     (dma_axi_rdata),
      .m_axi_rresp     (dma_axi_rresp),
      .m_axi_rlast     (dma_axi_rlast),
      .m_axi_rvalid    (dma_axi_rvalid),
      .m_axi_rready    (dma_axi_rready),
      .bus_quiet       (bus_quiet),
      .dma_seg_valid   (dma_seg_valid),
      .dma_seg_ready   (dma_seg_ready),
      .dma_seg_session (dma_seg_session),
      .dma_seg_len     (dma_seg_len),
      .dma_seg_flags   (dma_seg_flags),
      .dma_dat_valid   (dma_dat_valid),
      .dma_dat_ready   (dma_dat_ready),
      .dma_dat_data    (dma_dat_data),
      .dma_dat_last    (dma_dat_last),
      .dma_dat_error   (dma_dat_error),
      .dma_mss_session (dma_mss_session),
      .dma_mss_value   (dma_mss_value),
      .rxf_c2h_valid   (rxf_c2h_valid),
      .rxf_c2h_ready   (rxf_c2h_ready),
      .rxf_c2h_data    (rxf_c2h_data),
      .rxf_c2h_keep    (rxf_c2h_keep),
      .rxf_c2h_last    (rxf_c2h_last),
      .rxf_c2h_session (rxf_c2h_session),
      .rxf_c2h_len     (rxf_c2h_len),
      .rxf_c2h_seq     (rxf_c2h_seq),
      .dma_rxf_release (dma_rxf_release),
      .dma_desc_finish (dma_desc_finish),
      .dma_desc_session(dma_desc_session),
      .eng_evt_valid   (eng_evt_valid),
      .eng_evt_session (eng_evt_session),
      .eng_evt_state   (eng_evt_state),
      .ins_rec_valid   (ins_rec_valid),
      .ins_rec_ready   (ins_rec_ready),
      .ins_rec_order_id(ins_rec_order_id),
      .ins_rec_session (ins_rec_session),
      .ins_rec_template(ins_rec_template),
      .ins_rec_status  (ins_rec_status),
      .ins_rec_arm_ts  (ins_rec_arm_ts),
      .ins_rec_first_ts(ins_rec_first_ts),
      .ins_rec_last_ts (ins_rec_last_ts),
      .irq_rx          (dma_irq_rx),
      .irq_evt         (dma_irq_evt),
      .irq_error       (dma_irq_error)
  );

  // AXI ISOLATION
  mst_axi_iso #(
      .ADDR_W(MST_AXI_ADDR_W),
      .DATA_W(MST_AXI_DATA_W),
      .ID_W  (MST_AXI_ID_W)
  ) u_axi_iso (
      .clk          (clk),
      .rst          (rst_copy[RST_AXI_ISO]),
      .rst_bus      (rst_bus_copy[BUS_AXI_ISO]),
      .s_axi_awid   (dma_axi_awid),
      .s_axi_awaddr (dma_axi_awaddr),
      .s_axi_awlen  (dma_axi_awlen),
      .s_axi_awvalid(dma_axi_awvalid),
      .s_axi_awready(dma_axi_awready),
      .s_axi_wdata  (dma_axi_wdata),
      .s_axi_wstrb  (dma_axi_wstrb),
      .s_axi_wlast  (dma_axi_wlast),
      .s_axi_wvalid (dma_axi_wvalid),
      .s_axi_wready (dma_axi_wready),
      .s_axi_bresp  (dma_axi_bresp),
      .s_axi_bvalid (dma_axi_bvalid),
      .s_axi_bready (dma_axi_bready),
      .s_axi_arid   (dma_axi_arid),
      .s_axi_araddr (dma_axi_araddr),
      .s_axi_arlen  (dma_axi_arlen),
      .s_axi_arvalid(dma_axi_arvalid),
      .s_axi_arready(dma_axi_arready),
      .s_axi_rdata  (dma_axi_rdata),
      .s_axi_rresp  (dma_axi_rresp),
      .s_axi_rlast  (dma_axi_rlast),
      .s_axi_rvalid (dma_axi_rvalid),
      .s_axi_rready (dma_axi_rready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .quiet        (bus_quiet)
  );

  // Every burst is INCR of 16-byte beats.
  assign m_axi_awsize  = AXI_SIZE_16;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_arsize  = AXI_SIZE_16;
  assign m_axi_arburst = AXI_BURST_INCR;

  // INSTRUMENTATION
  generate
    if (INSTR_EN != 0) begin : g_instr
      mst_instr u_instr (
          .clk              (clk),
          .rst              (rst_copy[RST_INSTR]),
          .cycle_count      (cycle_count),
          .ord_evt_valid    (ord_evt_valid),
          .ord_evt_kind     (ord_evt_kind),
          .ord_evt_tag      (ord_evt_tag),
          .ord_evt_session  (ord_evt_session),
          .ord_evt_order_id (ord_evt_order_id),
          .ord_evt_status   (ord_evt_status),
          .ord_evt_template (ord_evt_template),
          .ord_evt_arm_time (ord_evt_arm_time),
          .ord_open_req     (ord_open_req),
          .rtb_rsv_ok       (rtb_rsv_ok),
          .ord_open_tag     (ord_open_tag),
          .ord_open_session (ord_open_session),
          .ord_open_order_id(ord_open_order_id),
          .ins_evt_hold     (ins_evt_hold),
          .pt_valid         (bld_valid),
          .pt_first         (bld_first),
          .pt_copy          (bld_order),
          .pt_tag           (bld_tag),
          .mtx_eof_stb      (mtx_eof_stb),
          .mtx_eof_good     (mtx_eof_good),
          .bld_txe_valid    (bld_txe_valid),
          .bld_txe_kind     (bld_txe_kind),
          .bld_txe_session  (bld_txe_session),
          .reg_req          (reg_req),
          .reg_we           (reg_we),
          .reg_addr         (reg_addr),
          .reg_wdata        (reg_wdata),
          .reg_wstrb        (reg_wstrb),
          .reg_sel_counter  (reg_sel_counter),
          .reg_sel_trace    (reg_sel_trace),
          .counter_reg_ack  (counter_reg_ack),
          .counter_reg_rdata(counter_reg_rdata),
          .counter_reg_err  (counter_reg_err),
          .trace_reg_ack    (trace_reg_ack),
          .trace_reg_rdata  (trace_reg_rdata),
          .trace_reg_err    (trace_reg_err),
          .ins_rec_valid    (ins_rec_valid),
          .ins_rec_ready    (ins_rec_ready),
          .ins_rec_order_id (ins_rec_order_id),
          .ins_rec_session  (ins_rec_session),
          .ins_rec_template (ins_rec_template),
          .ins_rec_status   (ins_rec_status),
          .ins_rec_arm_ts   (ins_rec_arm_ts),
          .ins_rec_first_ts (ins_rec_first_ts),
          .ins_rec_last_ts  (ins_rec_last_ts)
      );
    end else begin : g_no_instr
      // The order events and the wire tap have no reader in this build.
      /* verilator lint_off UNUSEDSIGNAL */
      wire instr_inputs_unused = &{
        1'b0,
        reg_sel_counter,
        reg_sel_trace,
        cycle_count,
        mtx_eof_stb,
        mtx_eof_good,
        ord_evt_valid,
        ord_evt_kind,
        ord_evt_tag,
        ord_evt_session,
        ord_evt_order_id,
        ord_evt_status,
        ord_evt_template,
        ord_evt_arm_time,
        ord_open_order_id,
        ins_rec_ready
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign counter_reg_ack   = 1'b0;
      assign counter_reg_rdata = 32'd0;
      assign counter_reg_err   = 1'b0;
      assign trace_reg_ack     = 1'b0;
      assign trace_reg_rdata   = 32'd0;
      assign trace_reg_err     = 1'b0;
      assign ins_rec_valid     = 1'b0;
      assign ins_rec_order_id  = 16'd0;
      assign ins_rec_session   = 6'd0;
      assign ins_rec_template  = 3'd0;
      assign ins_rec_status    = 4'd0;
      assign ins_rec_arm_ts    = 64'd0;
      assign ins_rec_first_ts  = 64'd0;
      assign ins_rec_last_ts   = 64'd0;
      assign ins_evt_hold      = 1'b0;
    end
  endgenerate

endmodule
