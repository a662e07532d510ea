// Frame builder that streams headers and payload of one frame at a time in wire lanes.
module mst_frame_builder (
    input wire        clk,
    input wire        rst,
    input wire [31:0] ts_clock,

    // ORDER START
    input wire        ord_start,
    input wire [ 1:0] ord_start_tag,
    input wire [ 5:0] ord_start_session,
    input wire [ 2:0] ord_start_tmpl,
    input wire [ 8:0] ord_start_len,
    input wire [15:0] ord_start_psum,
    input wire        ord_start_lane4,

    // SCHEDULER
    input  wire       sch_prep_stb,
    input  wire [1:0] sch_prep_class,
    input  wire [5:0] sch_prep_session,
    input  wire [2:0] sch_prep_ctrl,
    input  wire       sch_prep_arp_reply,
    input  wire       sch_prep_rst_reply,
    input  wire       sch_prep_cancel,
    input  wire       sch_start,
    input  wire       sch_start_lane4,
    output wire       bld_prep_idle,
    output wire       bld_prep_ready,
    output wire       bld_prep_drop,
    output wire       bld_free,
    output wire       bld_arp_reply_pending,
    input  wire       sch_blk_valid,
    input  wire [5:0] sch_blk_session,
    output wire       bld_blk_ready,

    // TEMPLATE STORE
    output wire         bld_tpl_rd_req,
    output wire         bld_tpl_rd_en,
    output wire [ 11:0] bld_tpl_rd_addr,
    input  wire [255:0] tpl_rd_data,

    // SEQUENCE ACCOUNTING
    output wire [ 5:0] bld_sqa_session,
    input  wire [31:0] sqa_snd_nxt,

    // FIRST-WORD SOURCES
    input wire [  47:0] cfg_local_mac,
    input wire [  63:0] stb_vlan_on_vec,
    input wire [1023:0] stb_vlan_tci_vec,  // session x 16
    input wire [ 511:0] stb_hop_match,     // session x 8 ARP entries
    input wire [   7:0] stb_arp_valid,
    input wire [ 383:0] stb_arp_mac,       // entry x 48
    input wire [  63:0] eng_ts_on_vec,

    // SESSION TABLE
    output wire [ 5:0] bld_stb_session,
    input  wire [31:0] stb_local_ip,
    input  wire [31:0] stb_peer_ip,
    input  wire [15:0] stb_local_port,
    input  wire [15:0] stb_peer_port,
    input  wire [15:0] stb_ip_sum,
    input  wire [15:0] stb_tcp_sum,
    input  wire [15:0] stb_mss,
    input  wire [ 3:0] stb_wscale,
    input  wire        stb_ts_offer,

    // SESSION ENGINE
    output wire [ 5:0] bld_eng_session,
    input  wire [31:0] eng_rcv_nxt,
    input  wire [15:0] eng_rcv_wnd,
    input  wire [31:0] eng_ts_recent,
    /* verilator lint_off UNUSEDSIGNAL */  // the option follows eng_ts_on_vec at the start
    input  wire        eng_ts_on,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] eng_snd_una,
    /* verilator lint_off UNUSEDSIGNAL */  // the FIN form follows eng_fin_sent, not the state
    input  wire [ 3:0] eng_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] eng_iss,
    /* verilator lint_off UNUSEDSIGNAL */  // effective peer MSS limits host segments, not headers
    input  wire [15:0] eng_mss,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        eng_fin_sent,
    input  wire        eng_snd_wscale_ok,
    input  wire        eng_rst_reply,
    input  wire        eng_rst_ack_form,
    input  wire [31:0] eng_rst_seq,

    // RETRANSMIT BUFFER
    output wire        bld_seg_req,
    output wire [ 5:0] bld_seg_session,
    output wire        bld_seg_kind,
    input  wire        rtb_seg_ack,
    input  wire        rtb_seg_found,
    input  wire [31:0] rtb_seg_seq,
    input  wire [10:0] rtb_seg_len,
    input  wire [15:0] rtb_seg_psum,
    input  wire [ 7:0] rtb_seg_flags,
    input  wire [10:0] rtb_seg_handle,
    output wire        bld_seg_start,
    output wire        bld_seg_cancel,
    output wire        bld_pay_start,
    output wire [10:0] bld_pay_handle,
    output wire [10:0] bld_pay_len,
    input  wire        rtb_pay_valid,
    input  wire [63:0] rtb_pay_data,
    /* verilator lint_off UNUSEDSIGNAL */  // the stream length is known, the checker compares it
    input  wire        rtb_pay_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // RESET REPLY AT THE HEAD OF ITS QUEUE
    input  wire [47:0] rsp_mac,
    input  wire        rsp_vlan,
    input  wire [15:0] rsp_tci,
    input  wire [31:0] rsp_ip,
    input  wire [15:0] rsp_peer_port,
    input  wire [15:0] rsp_local_port,
    input  wire [31:0] rsp_seq,
    input  wire [31:0] rsp_ack,
    input  wire [ 7:0] rsp_flags,
    input  wire [15:0] rsp_ip_sum,
    input  wire [15:0] rsp_tcp_sum,
    output wire        bld_rsp_done,

    // PARSER
    input wire        prs_arp_req_valid,
    input wire [ 5:0] prs_arp_req_session,
    input wire [31:0] prs_arp_req_ip,
    input wire [47:0] prs_arp_req_mac,

    // WORD STREAM
    output wire        bld_valid,
    output wire [63:0] bld_data,
    output wire [ 7:0] bld_keep,
    output wire        bld_first,
    output wire        bld_last,
    output wire        bld_lane4,
    output wire        bld_order,
    output wire [ 1:0] bld_tag,
    output wire [ 6:0] bld_payload_pos,
    output wire [ 6:0] bld_csum_pos,
    output wire [15:0] bld_tcp_sum,

    // PATCH POINT
    input wire        pt_valid,
    input wire        pt_last,
    input wire        pt_abort,
    input wire [15:0] pt_payload_sum,

    // TRANSMIT EVENTS
    output reg        bld_txe_valid,
    output reg [ 5:0] bld_txe_session,
    output reg [ 2:0] bld_txe_kind,
    output reg [ 2:0] bld_txe_ctrl,
    output reg [ 7:0] bld_txe_flags,
    output reg [31:0] bld_txe_seq,
    output reg [10:0] bld_txe_len,
    output reg [31:0] bld_txe_ack,
    output reg [15:0] bld_txe_wnd,
    output reg [31:0] bld_txe_tsval,
    output reg        bld_txe_good,
    output reg [15:0] bld_txe_psum
);

  `include "mst_defs.vh"

  localparam integer RTB_PAY_LAT = 4;
  localparam [MST_WORD_IDX_W-1:0] WORD_AFTER_START = 8'd2;  // words 0 and 1 come from the start
  localparam [MST_WORD_IDX_W-1:0] ROW_LEAD = 8'd2;  // row read to its first chunk

  // PREPARED FRAME
  wire        prep_idle;
  wire        prep_ready;
  wire [ 1:0] prep_class;
  wire [ 5:0] prep_session;
  wire [ 2:0] prep_ctrl;
  wire        prep_arp_reply;
  wire        prep_rst_reply;
  wire [31:0] prep_arp_ip;
  wire [47:0] prep_arp_mac;
  wire [31:0] prep_seq;
  wire [10:0] prep_len;
  wire [15:0] prep_psum;
  wire [ 7:0] prep_flags;
  wire [10:0] prep_handle;

  mst_frame_prep u_prep (
      .clk                  (clk),
      .rst                  (rst),
      .sch_prep_stb         (sch_prep_stb),
      .sch_prep_class       (sch_prep_class),
      .sch_prep_session     (sch_prep_session),
      .sch_prep_ctrl        (sch_prep_ctrl),
      .sch_prep_arp_reply   (sch_prep_arp_reply),
      .sch_prep_rst_reply   (sch_prep_rst_reply),
      .sch_prep_cancel      (sch_prep_cancel),
      .sch_start            (sch_start),
      .bld_prep_drop        (bld_prep_drop),
      .bld_arp_reply_pending(bld_arp_reply_pending),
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
      .prs_arp_req_valid    (prs_arp_req_valid),
      .prs_arp_req_session  (prs_arp_req_session),
      .prs_arp_req_ip       (prs_arp_req_ip),
      .prs_arp_req_mac      (prs_arp_req_mac),
      .prep_idle            (prep_idle),
      .prep_ready           (prep_ready),
      .prep_class           (prep_class),
      .prep_session         (prep_session),
      .prep_ctrl            (prep_ctrl),
      .prep_arp_reply       (prep_arp_reply),
      .prep_rst_reply       (prep_rst_reply),
      .prep_arp_ip          (prep_arp_ip),
      .prep_arp_mac         (prep_arp_mac),
      .prep_seq             (prep_seq),
      .prep_len             (prep_len),
      .prep_psum            (prep_psum),
      .prep_flags           (prep_flags),
      .prep_handle          (prep_handle)
  );

  assign bld_prep_idle = prep_idle;

  // START
  wire        start_any;
  wire [ 5:0] start_session;
  wire        start_lane4;
  wire        start_arp;
  wire        start_arp_reply;
  wire        start_rsp;
  wire        start_frame_vlan;
  wire [15:0] start_frame_tci;
  wire        start_frame_ts;
  wire [47:0] start_frame_dst;
  wire [ 6:0] start_frame_csum_pos;
  wire [ 6:0] start_frame_payload_pos;
  wire [63:0] start_word;
  wire [63:0] start_second_word;

  mst_frame_start u_start (
      .ord_start              (ord_start),
      .ord_start_session      (ord_start_session),
      .ord_start_lane4        (ord_start_lane4),
      .sch_start              (sch_start),
      .sch_start_lane4        (sch_start_lane4),
      .prep_session           (prep_session),
      .prep_class             (prep_class),
      .prep_ctrl              (prep_ctrl),
      .prep_arp_reply         (prep_arp_reply),
      .prep_rst_reply         (prep_rst_reply),
      .prep_arp_mac           (prep_arp_mac),
      .cfg_local_mac          (cfg_local_mac),
      .stb_vlan_on_vec        (stb_vlan_on_vec),
      .stb_vlan_tci_vec       (stb_vlan_tci_vec),
      .stb_hop_match          (stb_hop_match),
      .stb_arp_valid          (stb_arp_valid),
      .stb_arp_mac            (stb_arp_mac),
      .eng_ts_on_vec          (eng_ts_on_vec),
      .rsp_mac                (rsp_mac),
      .rsp_vlan               (rsp_vlan),
      .rsp_tci                (rsp_tci),
      .start_any              (start_any),
      .start_session          (start_session),
      .start_lane4            (start_lane4),
      .start_arp              (start_arp),
      .start_arp_reply        (start_arp_reply),
      .start_rsp              (start_rsp),
      .start_frame_vlan       (start_frame_vlan),
      .start_frame_tci        (start_frame_tci),
      .start_frame_ts         (start_frame_ts),
      .start_frame_dst        (start_frame_dst),
      .start_frame_csum_pos   (start_frame_csum_pos),
      .start_frame_payload_pos(start_frame_payload_pos),
      .start_word             (start_word),
      .start_second_word      (start_second_word)
  );

  // SHARED READ PORTS
  assign bld_stb_session = start_session;
  assign bld_eng_session = bld_stb_session;
  assign bld_sqa_session = start_session;

  // RUNNING FRAME
  reg run_active_reg;
  reg run_order_reg;
  reg [1:0] run_class_reg;
  reg [5:0] run_session_reg;
  reg [2:0] run_ctrl_reg;
  reg run_arp_reg;
  reg run_arp_reply_reg;
  reg run_rsp_reg;
  reg [31:0] run_arp_ip_reg;
  reg [47:0] run_dst_mac_reg;
  reg run_lane4_reg;
  reg [2:0] run_tmpl_reg;
  reg [10:0] run_len_reg;
  reg [15:0] run_psum_reg;
  reg [10:0] run_handle_reg;
  reg [31:0] run_desc_seq_reg;
  reg [7:0] run_desc_flags_reg;
  reg [31:0] run_snd_nxt_reg;
  reg [15:0] run_ip_id_reg;
  reg [31:0] run_tsval_reg;
  reg run_vlan_reg;
  reg [15:0] run_vlan_tci_reg;
  reg [47:0] run_src_mac_reg;
  reg run_ts_reg;
  reg [MST_WORD_IDX_W-1:0] word_index_reg;  // word loaded on the coming edge

  // layout, from the cycle after the start
  reg layout_valid_reg;
  reg [MST_WORD_IDX_W-1:0] last_index_reg;
  reg [7:0] last_keep_reg;
  reg [MST_WORD_IDX_W-1:0] pay_first_word_reg;
  reg pay_offset6_reg;
  reg has_payload_reg;

  // HEADER
  // The fields are valid in the cycle after the start, when the table and engine reads return.
  // The checksums are summed in the cycle after that.
  wire layout_cycle = run_active_reg && word_index_reg == 2;
  wire sum_cycle = run_active_reg && layout_valid_reg && word_index_reg == 3 && !run_arp_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // words and the 6-byte offset need bits 6:2 only
  wire [6:0] image_header_len;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [10:0] frame_end;
  wire [63:0] image_word;
  wire [15:0] tcp_sum;
  wire [7:0] run_flags;
  wire [31:0] run_seq;
  wire [31:0] run_ack;
  wire [15:0] run_wnd;
  wire [31:0] run_txe_tsval;

  mst_frame_header #(
      .WORD_IDX_W(MST_WORD_IDX_W)
  ) u_header (
      .clk              (clk),
      .layout_cycle     (layout_cycle),
      .sum_cycle        (sum_cycle),
      .word_index       (word_index_reg),
      .run_order        (run_order_reg),
      .run_class        (run_class_reg),
      .run_ctrl         (run_ctrl_reg),
      .run_arp          (run_arp_reg),
      .run_arp_reply    (run_arp_reply_reg),
      .run_rsp          (run_rsp_reg),
      .run_lane4        (run_lane4_reg),
      .run_vlan         (run_vlan_reg),
      .run_vlan_tci     (run_vlan_tci_reg),
      .run_dst_mac      (run_dst_mac_reg),
      .run_src_mac      (run_src_mac_reg),
      .run_arp_ip       (run_arp_ip_reg),
      .run_ip_id        (run_ip_id_reg),
      .run_len          (run_len_reg),
      .run_psum         (run_psum_reg),
      .run_tsval        (run_tsval_reg),
      .run_ts           (run_ts_reg),
      .run_desc_seq     (run_desc_seq_reg),
      .run_desc_flags   (run_desc_flags_reg),
      .run_snd_nxt      (run_snd_nxt_reg),
      .stb_local_ip     (stb_local_ip),
      .stb_peer_ip      (stb_peer_ip),
      .stb_local_port   (stb_local_port),
      .stb_peer_port    (stb_peer_port),
      .stb_ip_sum       (stb_ip_sum),
      .stb_tcp_sum      (stb_tcp_sum),
      .stb_mss          (stb_mss),
      .stb_wscale       (stb_wscale),
      .stb_ts_offer     (stb_ts_offer),
      .eng_rcv_nxt      (eng_rcv_nxt),
      .eng_rcv_wnd      (eng_rcv_wnd),
      .eng_ts_recent    (eng_ts_recent),
      .eng_snd_una      (eng_snd_una),
      .eng_iss          (eng_iss),
      .eng_fin_sent     (eng_fin_sent),
      .eng_snd_wscale_ok(eng_snd_wscale_ok),
      .eng_rst_reply    (eng_rst_reply),
      .eng_rst_ack_form (eng_rst_ack_form),
      .eng_rst_seq      (eng_rst_seq),
      .rsp_ip           (rsp_ip),
      .rsp_peer_port    (rsp_peer_port),
      .rsp_local_port   (rsp_local_port),
      .rsp_seq          (rsp_seq),
      .rsp_ack          (rsp_ack),
      .rsp_flags        (rsp_flags),
      .rsp_ip_sum       (rsp_ip_sum),
      .rsp_tcp_sum      (rsp_tcp_sum),
      .header_len       (image_header_len),
      .frame_end        (frame_end),
      .image_word       (image_word),
      .tcp_sum          (tcp_sum),
      .run_flags        (run_flags),
      .run_seq          (run_seq),
      .run_ack          (run_ack),
      .run_wnd          (run_wnd),
      .run_txe_tsval    (run_txe_tsval)
  );

  // WORD SELECTION
  wire drain_valid;
  wire start_abort;
  wire loading = run_active_reg && !(pt_abort && !drain_valid);
  wire is_last = layout_valid_reg && word_index_reg == last_index_reg;
  wire [MST_WORD_IDX_W-1:0] pay_rel = word_index_reg - pay_first_word_reg;
  wire [MST_WORD_IDX_W-1:0] pay_rel_next = pay_rel + ROW_LEAD;  // word whose row is read now
  wire in_payload = layout_valid_reg && has_payload_reg && word_index_reg >= pay_first_word_reg;
  wire at_first_payload = in_payload && word_index_reg == pay_first_word_reg;
  reg [255:0] row_reg;
  reg [47:0] prev_chunk_reg;
  reg [63:0] chunk;
  reg [63:0] word_data;
  wire [7:0] word_keep = is_last ? last_keep_reg : 8'hff;
  reg [63:0] keep_mask;

  integer lane;

  always @(*) begin
    if (!run_order_reg) begin
      chunk = rtb_pay_valid ? rtb_pay_data : 64'd0;
    end else if (pay_rel[1:0] == 2'd0) begin
      chunk = tpl_rd_data[63:0];
    end else begin
      chunk = row_reg[{pay_rel[1:0], 6'd0}+:64];
    end

    if (!in_payload) begin
      word_data = image_word;
    end else if (pay_offset6_reg) begin
      word_data = {chunk[15:0], at_first_payload ? image_word[47:0] : prev_chunk_reg};
    end else begin
      word_data = {chunk[47:0], at_first_payload ? image_word[15:0] : prev_chunk_reg[47:32]};
    end

    for (lane = 0; lane < MST_KEEP_W; lane = lane + 1) begin
      keep_mask[8*lane+:8] = {8{word_keep[lane]}};
    end
  end

  // PAYLOAD FETCH
  // Template rows are read two cycles before their first chunk is sent, because the store
  // registers its read data. The buffer stream is started RTB_PAY_LAT cycles before the first
  // payload word.
  // The request leaves before the patcher's abort, so that the store can drive its macros from
  // it. The read itself is withdrawn when the abort arrives in the same cycle.
  assign bld_tpl_rd_req = run_active_reg && run_order_reg && layout_valid_reg && has_payload_reg &&
      word_index_reg + ROW_LEAD >= pay_first_word_reg && pay_rel_next[1:0] == 2'd0 &&
      {pay_rel_next, 3'd0} < run_len_reg;
  assign bld_tpl_rd_en = bld_tpl_rd_req && !pt_abort;
  assign bld_tpl_rd_addr = {run_session_reg, run_tmpl_reg, pay_rel_next[4:2]};
  // The first payload word can be word 6, so the stream may have to start in the layout cycle,
  // from the layout of that cycle.
  wire [MST_WORD_IDX_W-1:0] pay_first_now = layout_valid_reg ? pay_first_word_reg :
      {4'd0, image_header_len[6:3]};
  wire has_payload_now = layout_valid_reg ? has_payload_reg : run_len_reg != 11'd0;
  assign bld_pay_start = run_active_reg && !run_order_reg && (layout_valid_reg || layout_cycle) &&
      has_payload_now && word_index_reg + RTB_PAY_LAT[MST_WORD_IDX_W-1:0] == pay_first_now;
  assign bld_pay_handle = run_handle_reg;
  assign bld_pay_len = run_len_reg;

  // RESET REPLY RELEASE
  // The reply queue keeps its head until the header fields have been taken in the layout cycle.
  assign bld_rsp_done = (layout_cycle && run_rsp_reg) || (start_abort && start_rsp);

  // DRAINING FRAME AND EVENTS
  mst_frame_events u_events (
      .clk            (clk),
      .rst            (rst),
      .pt_valid       (pt_valid),
      .pt_last        (pt_last),
      .pt_abort       (pt_abort),
      .pt_payload_sum (pt_payload_sum),
      .ord_start      (ord_start),
      .ord_start_len  (ord_start_len),
      .ord_start_psum (ord_start_psum),
      .sqa_snd_nxt    (sqa_snd_nxt),
      .start_any      (start_any),
      .start_session  (start_session),
      .start_arp      (start_arp),
      .start_rsp      (start_rsp),
      .prep_ready     (prep_ready),
      .prep_class     (prep_class),
      .prep_session   (prep_session),
      .prep_ctrl      (prep_ctrl),
      .prep_seq       (prep_seq),
      .prep_len       (prep_len),
      .prep_psum      (prep_psum),
      .bld_prep_ready (bld_prep_ready),
      .bld_free       (bld_free),
      .run_active     (run_active_reg),
      .run_order      (run_order_reg),
      .run_class      (run_class_reg),
      .run_session    (run_session_reg),
      .run_ctrl       (run_ctrl_reg),
      .run_arp        (run_arp_reg),
      .run_rsp        (run_rsp_reg),
      .run_len        (run_len_reg),
      .run_psum       (run_psum_reg),
      .run_flags      (run_flags),
      .run_seq        (run_seq),
      .run_ack        (run_ack),
      .run_wnd        (run_wnd),
      .run_txe_tsval  (run_txe_tsval),
      .loading        (loading),
      .is_last        (is_last),
      .drain_valid    (drain_valid),
      .start_abort    (start_abort),
      .sch_blk_valid  (sch_blk_valid),
      .sch_blk_session(sch_blk_session),
      .bld_blk_ready  (bld_blk_ready),
      .bld_txe_valid  (bld_txe_valid),
      .bld_txe_session(bld_txe_session),
      .bld_txe_kind   (bld_txe_kind),
      .bld_txe_ctrl   (bld_txe_ctrl),
      .bld_txe_flags  (bld_txe_flags),
      .bld_txe_seq    (bld_txe_seq),
      .bld_txe_len    (bld_txe_len),
      .bld_txe_ack    (bld_txe_ack),
      .bld_txe_wnd    (bld_txe_wnd),
      .bld_txe_tsval  (bld_txe_tsval),
      .bld_txe_good   (bld_txe_good),
      .bld_txe_psum   (bld_txe_psum)
  );

  // IP IDENTIFICATION
  reg [15:0] ip_id_reg;

  // WORD STREAM OUTPUT
  // Registered words, with the first word of a frame taken straight from the start cycle.
  reg        out_valid_reg;
  reg [63:0] out_data_reg;
  reg [ 7:0] out_keep_reg;
  reg        out_last_reg;
  reg        out_lane4_reg;
  reg        out_order_reg;
  reg [ 1:0] out_tag_reg;
  reg [ 6:0] out_payload_pos_reg;
  reg [ 6:0] out_csum_pos_reg;
  reg [15:0] out_tcp_sum_reg;

  assign bld_valid = start_any || out_valid_reg;
  assign bld_data = start_any ? start_word : out_data_reg;
  assign bld_keep = start_any ? (start_lane4 ? 8'hf0 : 8'hff) : out_keep_reg;
  assign bld_first = start_any;
  assign bld_last = !start_any && out_last_reg;
  assign bld_lane4 = start_any ? start_lane4 : out_lane4_reg;
  assign bld_order = start_any ? ord_start : out_order_reg;
  assign bld_tag = start_any ? ord_start_tag : out_tag_reg;
  assign bld_payload_pos = start_any ? start_frame_payload_pos : out_payload_pos_reg;
  assign bld_csum_pos = start_any ? start_frame_csum_pos : out_csum_pos_reg;
  assign bld_tcp_sum = out_tcp_sum_reg;

  // REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      run_active_reg       <= 1'b0;
      run_order_reg        <= 1'b0;
      run_class_reg        <= MST_CLASS_CTRL;
      run_session_reg      <= 6'd0;
      run_ctrl_reg         <= 3'd0;
      run_arp_reg          <= 1'b0;
      run_arp_reply_reg    <= 1'b0;
      run_rsp_reg          <= 1'b0;
      run_lane4_reg        <= 1'b0;
      run_tmpl_reg         <= 3'd0;
      run_len_reg          <= 11'd0;
      run_vlan_reg         <= 1'b0;
      run_ts_reg           <= 1'b0;
      word_index_reg       <= {MST_WORD_IDX_W{1'b0}};
      layout_valid_reg     <= 1'b0;
      has_payload_reg      <= 1'b0;
      ip_id_reg            <= 16'd0;
      out_valid_reg        <= 1'b0;
      out_last_reg         <= 1'b0;
      out_lane4_reg        <= 1'b0;
      out_order_reg        <= 1'b0;
      out_tag_reg          <= 2'd0;
      out_payload_pos_reg  <= 7'd0;
      out_csum_pos_reg     <= 7'd0;
      out_tcp_sum_reg      <= 16'd0;
      out_data_reg         <= 64'd0;
      out_keep_reg         <= 8'd0;
    end else begin
      // frame start, which loads the second word
      if (start_any) begin
        run_active_reg      <= !pt_abort;
        run_order_reg       <= ord_start;
        run_class_reg       <= ord_start ? MST_CLASS_ORDER : prep_class;
        run_session_reg     <= start_session;
        run_ctrl_reg        <= prep_ctrl;
        run_arp_reg         <= start_arp;
        run_arp_reply_reg   <= start_arp_reply;
        run_rsp_reg         <= start_rsp;
        run_lane4_reg       <= start_lane4;
        run_tmpl_reg        <= ord_start_tmpl;
        run_len_reg         <= ord_start ? {2'd0, ord_start_len} : prep_len;
        run_vlan_reg        <= start_frame_vlan;
        run_ts_reg          <= start_frame_ts;
        word_index_reg      <= WORD_AFTER_START;
        layout_valid_reg    <= 1'b0;
        out_valid_reg       <= !pt_abort;
        out_last_reg        <= 1'b0;
        out_lane4_reg       <= start_lane4;
        out_order_reg       <= ord_start;
        out_tag_reg         <= ord_start_tag;
        out_payload_pos_reg <= start_frame_payload_pos;
        out_csum_pos_reg    <= start_frame_csum_pos;
        out_tcp_sum_reg     <= 16'd0;
        out_data_reg        <= start_second_word;
        out_keep_reg        <= 8'hff;
        if (!start_arp) begin
          ip_id_reg <= ip_id_reg + 16'd1;
        end
      end else if (loading) begin
        out_valid_reg  <= 1'b1;
        out_last_reg   <= is_last;
        out_data_reg   <= word_data & keep_mask;
        out_keep_reg   <= word_keep;
        word_index_reg <= word_index_reg + 1'b1;
        if (is_last) begin
          run_active_reg <= 1'b0;
        end
        if (layout_cycle) begin
          layout_valid_reg <= 1'b1;
          has_payload_reg  <= (run_len_reg != 11'd0);
        end
        if (sum_cycle) begin
          out_tcp_sum_reg <= tcp_sum;
        end
      end else begin
        out_valid_reg  <= 1'b0;
        out_last_reg   <= 1'b0;
        out_order_reg  <= 1'b0;
        out_data_reg   <= 64'd0;
        out_keep_reg   <= 8'd0;
        run_active_reg <= 1'b0;
      end
    end
  end

  // DATAPATH REGISTERS
  always @(posedge clk) begin
    if (start_any) begin
      run_arp_ip_reg     <= prep_arp_ip;
      run_dst_mac_reg    <= start_frame_dst;
      run_src_mac_reg    <= cfg_local_mac;
      run_vlan_tci_reg   <= start_frame_tci;
      run_psum_reg       <= ord_start ? ord_start_psum : prep_psum;
      run_handle_reg     <= prep_handle;
      run_desc_seq_reg   <= prep_seq;
      run_desc_flags_reg <= prep_flags;
      run_snd_nxt_reg    <= sqa_snd_nxt;
      run_ip_id_reg      <= ip_id_reg;
      run_tsval_reg      <= ts_clock;
    end

    if (layout_cycle) begin
      last_index_reg     <= frame_end[10:3];
      last_keep_reg      <= 8'hff >> (3'd7 - frame_end[2:0]);
      pay_first_word_reg <= {4'd0, image_header_len[6:3]};
      pay_offset6_reg    <= image_header_len[2];
    end

    if (in_payload) begin
      prev_chunk_reg <= chunk[63:16];
      if (pay_rel[1:0] == 2'd0) begin
        row_reg <= tpl_rd_data;
      end
    end
  end

endmodule
