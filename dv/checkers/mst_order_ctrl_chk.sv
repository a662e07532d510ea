// Strategy port, start and status assertions for mst_order_ctrl.
module mst_order_ctrl_chk (
    input wire       clk,
    input wire       rst,
    input wire       s_strat_valid,
    input wire       s_strat_ready,
    input wire [1:0] s_strat_op,
    input wire       m_strat_status_valid,
    input wire [3:0] m_strat_status_code,
    input wire       ord_meta_rd_en,
    input wire [3:0] ord_tmpl_busy,
    input wire       ord_rsv_req,
    input wire [1:0] ord_rsv_count,
    input wire       ord_rsv_release,
    input wire [3:0] ord_rsv_release_count,
    input wire       sch_order_ok,
    input wire       ord_start,
    input wire [1:0] ord_start_tag,
    input wire       ord_fld_wr,
    input wire [1:0] ord_fld_tag,
    input wire       ord_open_req,
    input wire       rtb_rsv_ok,
    input wire [1:0] ord_open_tag,
    input wire       pt_done_valid,
    input wire [1:0] pt_done_tag,
    input wire [3:0] status_count,
    input wire       status_overflow,
    input wire [4:0] evt_count,
    input wire       evt_overflow,
    input wire [1:0] s_strat_tag,
    input wire [1:0] m_strat_status_tag,
    input wire [15:0] m_strat_status_order_id,
    input wire       ord_evt_valid,
    input wire [2:0] ord_evt_kind,
    input wire [1:0] ord_evt_tag,
    input wire [15:0] ord_evt_order_id,
    input wire       ins_evt_hold,
    input wire [3:0] slot_arming,
    input wire [3:0] slot_live,
    input wire       arming_any,
    input wire [1:0] arming_tag,
    input wire       arm_ok,
    input wire [3:0] arm_code,
    input wire [3:0] final_valid,
    input wire       thr_throttled,
    input wire       thr_chk_take,
    input wire [3:0] thr_slot_end,
    input wire [3:0] thr_slot_end_sent,
    input wire       blocked_now,
    input wire       candidate_any,
    input wire [1:0] candidate_tag,
    input wire       window_ok,
    input wire [3:0] slot_open,
    input wire [23:0] session_vec,
    input wire       eng_una_valid,
    input wire [5:0] eng_una_session
);

  localparam [1:0] OP_ARM = 2'd0;
  localparam [1:0] OP_CTRL = 2'd2;

  // STRATEGY PORT
  a_not_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_strat_ready);
  a_ready_rule :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      s_strat_ready == (status_count <= 4'd3 && evt_count <= 5'd8));
  a_known_op :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_strat_valid && s_strat_ready |-> s_strat_op <= OP_CTRL);

  // STATUS QUEUE
  a_no_status_overflow :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !status_overflow);
  a_status_count :
  assert property (@(posedge clk) disable iff ($sampled(rst)) status_count <= 4'd8);
  a_status_code :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      m_strat_status_valid |-> m_strat_status_code <= 4'd4 ||
      (m_strat_status_code >= 4'd8 && m_strat_status_code <= 4'd14));

  // EVENT QUEUE
  // The ready rule leaves room for every event still owed after an accepted beat.
  a_held_event_kept :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ins_evt_hold && ord_evt_valid |=>
      ord_evt_valid && $stable(ord_evt_kind) && $stable(ord_evt_tag) && $stable(ord_evt_order_id));
  a_no_event_overflow :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !evt_overflow);
  a_event_count :
  assert property (@(posedge clk) disable iff ($sampled(rst)) evt_count <= 5'd16);

  // METADATA AND BLOCKS
  // Every reader opens the slot on the request and the buffer's answer together.
  wire ord_open_valid = ord_open_req && rtb_rsv_ok;
  a_open_as_decided :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ord_open_valid == (arming_any && arm_ok));
  a_open_request_reserves :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ord_open_req == ord_rsv_req);
  a_meta_read_on_arm :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      ord_meta_rd_en |-> s_strat_valid && s_strat_ready && s_strat_op == OP_ARM);
  a_open_after_arm :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ord_open_valid |-> $past(ord_meta_rd_en));
  a_open_slot_busy :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ord_open_valid |-> ord_tmpl_busy[ord_open_tag]);
  a_block_count :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      ord_rsv_req |-> ord_rsv_count == 2'd1 || ord_rsv_count == 2'd2);
  a_release_count :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      ord_rsv_release |-> ord_rsv_release_count != 4'd0 && ord_rsv_release_count <= 4'd8);

  // START
  a_start_pulse :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ord_start |=> !ord_start);
  a_start_after_ok :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ord_start |-> $past(sch_order_ok));
  a_start_slot_busy :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ord_start |-> ord_tmpl_busy[ord_start_tag]);

  // PATCHER HANDOVER
  a_field_for_live_slot :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      ord_fld_wr |-> ord_tmpl_busy[ord_fld_tag] || (ord_open_valid && ord_open_tag == ord_fld_tag));
  a_done_for_live_slot :
  assert property (@(posedge clk) disable iff ($sampled(rst)) pt_done_valid |-> ord_tmpl_busy[pt_done_tag]);

  // TAG OWNERSHIP
  localparam [3:0] ST_REJ_TAG = 4'd8;
  localparam [3:0] ST_PROTOCOL = 4'd13;
  localparam integer STATUS_LATENCY = 10;

  wire arm_accept = s_strat_valid && s_strat_ready && s_strat_op == OP_ARM;
  wire final_beat = m_strat_status_valid && m_strat_status_code != ST_PROTOCOL &&
      m_strat_status_code != ST_REJ_TAG;

  a_arm_opens_free_tag :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      ord_meta_rd_en == (arm_accept && !ord_tmpl_busy[s_strat_tag]));

  // Final beats still owed per tag, counted so that an order is matched to its beat in tag order.
  logic [3:0] owed_count[0:3];
  logic [3:0] late_count[0:3];
  always_ff @(posedge clk) begin
    for (int t = 0; t < 4; t++) begin
      if (rst) begin
        owed_count[t] <= 4'd0;
        late_count[t] <= 4'd0;
      end else begin
        owed_count[t] <= owed_count[t] + (ord_meta_rd_en && s_strat_tag == t) -
            (final_beat && m_strat_status_tag == t);
        late_count[t] <= (owed_count[t] > {3'd0, ord_tmpl_busy[t]} &&
            !(final_beat && m_strat_status_tag == t)) ? late_count[t] + 4'd1 : 4'd0;
      end
    end
  end

  for (genvar g = 0; g < 4; g++) begin : g_tag
    a_busy_from_arm :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        !ord_tmpl_busy[g] ##1 ord_tmpl_busy[g] |-> $past(ord_meta_rd_en && s_strat_tag == g));
    a_owed_range :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        owed_count[g] <= 4'd9 && owed_count[g] >= {3'd0, ord_tmpl_busy[g]});
    a_final_after_free :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        final_beat && m_strat_status_tag == g |-> owed_count[g] > {3'd0, ord_tmpl_busy[g]});
    a_final_in_time :
    assert property (@(posedge clk) disable iff ($sampled(rst)) late_count[g] < STATUS_LATENCY);
  end

  // TRACKED ORDER
  // One order at a time is followed from its ARM to its final beat, which must carry its id.
  logic [1:0] track_state;
  logic [1:0] track_tag;
  logic [15:0] track_id;
  logic [15:0] arm_count;
  logic [3:0] track_ahead;  // final beats of older orders on the same tag still to come
  wire track_beat = final_beat && m_strat_status_tag == track_tag &&
      m_strat_status_order_id == track_id;

  always_ff @(posedge clk) begin
    if (rst) begin
      track_state <= 2'd0;
      arm_count   <= 16'd0;
    end else begin
      if (arm_accept) arm_count <= arm_count + 16'd1;
      case (track_state)
        2'd0:
        if (ord_meta_rd_en) begin
          track_state <= 2'd1;
          track_tag   <= s_strat_tag;
          track_id    <= arm_count;
          track_ahead <= owed_count[s_strat_tag] - (final_beat && m_strat_status_tag == s_strat_tag);
        end
        2'd1: begin
          if (final_beat && m_strat_status_tag == track_tag) track_ahead <= track_ahead - 4'd1;
          if (!ord_tmpl_busy[track_tag]) track_state <= 2'd2;
        end
        2'd2: begin
          if (final_beat && m_strat_status_tag == track_tag) track_ahead <= track_ahead - 4'd1;
          if (track_beat) track_state <= 2'd3;
        end
        default: if (ord_meta_rd_en && s_strat_tag == track_tag) track_state <= 2'd0;
      endcase
    end
  end

  a_tracked_no_early_final :
  assert property (@(posedge clk) disable iff ($sampled(rst)) track_state == 2'd1 |-> !track_beat);
  a_tracked_final_id :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      track_state == 2'd2 && final_beat && m_strat_status_tag == track_tag |->
      track_beat == (track_ahead == 4'd0));
  a_tracked_one_final :
  assert property (@(posedge clk) disable iff ($sampled(rst)) track_state == 2'd3 |-> !track_beat);

  // THROTTLE CHECK
  localparam [3:0] ST_REJ_THROTTLED = 4'd14;

  a_take_at_check :
  assert property (@(posedge clk) disable iff ($sampled(rst)) thr_chk_take |-> arming_any && arm_ok);
  a_take_not_throttled :
  assert property (@(posedge clk) disable iff ($sampled(rst)) thr_chk_take |-> !thr_throttled);
  a_take_unless_ended :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      arming_any && arm_ok |-> thr_chk_take == !final_valid[arming_tag]);
  a_throttled_reserves_nothing :
  assert property (@(posedge clk) disable iff ($sampled(rst)) arming_any && thr_throttled |-> !ord_rsv_req);
  a_throttled_opens_nothing :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      arming_any && thr_throttled |-> !ord_open_valid);
  a_throttled_code :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      arming_any && !arm_ok && arm_code == ST_REJ_THROTTLED |-> thr_throttled);
  a_blocks_after_throttle :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      ord_rsv_req |-> !thr_throttled);

  // TOKEN OWNERS
  // Every order that outlives its check edge took a token, so the open and started slots are
  // exactly those that hold one, and only they report an end to the throttle.
  logic [3:0] took;
  always_ff @(posedge clk) begin
    if (rst) took <= 4'd0;
    else took <= (took & ~thr_slot_end) | (thr_chk_take ? (4'b0001 << arming_tag) : 4'b0000);
  end

  a_holders_are_open_slots :
  assert property (@(posedge clk) disable iff ($sampled(rst)) took == (slot_live & ~slot_arming));
  a_end_of_holder :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (thr_slot_end & ~took) == 4'd0);
  a_end_is_final :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (thr_slot_end & ~final_valid) == 4'd0);
  a_sent_is_end :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (thr_slot_end_sent & ~thr_slot_end) == 4'd0);
  a_no_end_of_arming :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (thr_slot_end & slot_arming) == 4'd0);

  // PROTOCOL ID OF A TAG UNUSED SINCE RESET
  logic [3:0] used_tag;
  always_ff @(posedge clk) begin
    if (rst) used_tag <= 4'd0;
    else if (arm_accept) used_tag[s_strat_tag] <= 1'b1;
  end

  a_protocol_unused_id :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      m_strat_status_valid && m_strat_status_code == ST_PROTOCOL && !used_tag[m_strat_status_tag] |->
      m_strat_status_order_id == 16'd0);

  // PERSIST REQUESTS
  // A waiting slot is reported again only after a window update of its session, so the reports
  // never outrun the engine's own events. A report on the edge of an update read the window
  // before it, so that update still allows one more.
  logic [3:0] reported;
  always_ff @(posedge clk) begin
    if (rst) begin
      reported <= 4'd0;
    end else begin
      if (blocked_now) reported[candidate_tag] <= 1'b1;
      for (int i = 0; i < 4; i++) begin
        if (!slot_open[i] || (eng_una_valid && eng_una_session == session_vec[6*i+:6]) ||
            (candidate_any && candidate_tag == 2'(i) && window_ok)) begin
          reported[i] <= 1'b0;
        end
      end
    end
  end

  a_report_after_update :
  assert property (@(posedge clk) disable iff ($sampled(rst)) blocked_now |-> !reported[candidate_tag]);

endmodule

bind mst_order_ctrl mst_order_ctrl_chk u_chk (
    .clk                  (clk),
    .rst                  (rst),
    .s_strat_valid        (s_strat_valid),
    .s_strat_ready        (s_strat_ready),
    .s_strat_op           (s_strat_op),
    .m_strat_status_valid (m_strat_status_valid),
    .m_strat_status_code  (m_strat_status_code),
    .ord_meta_rd_en       (ord_meta_rd_en),
    .ord_tmpl_busy        (ord_tmpl_busy),
    .ord_rsv_req          (ord_rsv_req),
    .ord_rsv_count        (ord_rsv_count),
    .ord_rsv_release      (ord_rsv_release),
    .ord_rsv_release_count(ord_rsv_release_count),
    .sch_order_ok         (sch_order_ok),
    .ord_start            (ord_start),
    .ord_start_tag        (ord_start_tag),
    .ord_fld_wr           (ord_fld_wr),
    .ord_fld_tag          (ord_fld_tag),
    .ord_open_req         (ord_open_req),
    .rtb_rsv_ok           (rtb_rsv_ok),
    .ord_open_tag         (ord_open_tag),
    .pt_done_valid        (pt_done_valid),
    .pt_done_tag          (pt_done_tag),
    .status_count         (status_count),
    .status_overflow      (status_overflow),
    .evt_count            (evt_count),
    .evt_overflow         (evt_overflow),
    .s_strat_tag          (s_strat_tag),
    .m_strat_status_tag   (m_strat_status_tag),
    .m_strat_status_order_id(m_strat_status_order_id),
    .ord_evt_valid        (ord_evt_valid),
    .ord_evt_kind         (ord_evt_kind),
    .ord_evt_tag          (ord_evt_tag),
    .ord_evt_order_id     (ord_evt_order_id),
    .ins_evt_hold         (ins_evt_hold),
    .slot_arming          (slot_arming),
    .slot_live            (slot_live),
    .arming_any           (arming_any),
    .arming_tag           (arming_tag),
    .arm_ok               (arm_ok),
    .arm_code             (arm_code),
    .final_valid          (final_valid),
    .thr_throttled        (thr_throttled),
    .thr_chk_take         (thr_chk_take),
    .thr_slot_end         (thr_slot_end),
    .thr_slot_end_sent    (thr_slot_end_sent),
    .blocked_now          (blocked_now),
    .candidate_any        (candidate_any),
    .candidate_tag        (candidate_tag),
    .window_ok            (window_ok),
    .slot_open            (slot_open),
    .session_vec          (session_vec),
    .eng_una_valid        (eng_una_valid),
    .eng_una_session      (eng_una_session)
);
