// Formal harness of mst_order_ctrl with one tracked order and two sessions.
module mst_order_ctrl_formal #(
    parameter integer STATUS_LATENCY = 10,  // edges from a freed tag to its final status beat
    parameter integer COUNT_CHECKS = 1,     // final beats owed per tag
    parameter integer TRACK_CHECKS = 1,     // final beat of the tracked order
    parameter integer BASE_CHECKS = 1,      // ownership, queues and the ready rule
    parameter integer SPEC_CHECKS = 0       // bit 1: PROTOCOL id of a tag unused since reset
) (
    input wire clk,
    input wire rst,

    input wire        s_strat_valid,
    input wire [ 1:0] s_strat_op,
    input wire [ 1:0] s_strat_tag,
    input wire [ 5:0] s_strat_session,
    input wire [ 2:0] s_strat_template,
    input wire [ 1:0] s_strat_field,
    input wire [63:0] s_strat_value,
    input wire        s_strat_commit,
    input wire        s_strat_abort,
    input wire        tpl_meta_valid,
    input wire [ 8:0] tpl_meta_len,
    input wire [15:0] tpl_meta_psum,
    input wire [ 3:0] tpl_meta_fld_en,
    input wire [ 7:0] tpl_meta_fld_kind,
    input wire        tpl_meta_slot_en,
    input wire        tpl_meta_trl_en,
    input wire [63:0] eng_data_ok,
    input wire [63:0] stb_vlan_on_vec,
    input wire        sqa_uw_idle,
    input wire [63:0] eng_sendable,
    input wire [63:0] stb_spec_mode,
    input wire        eng_reset_stb,
    input wire [ 5:0] eng_reset_session,
    input wire        eng_una_valid,
    input wire [ 5:0] eng_una_session,
    input wire [16:0] sqa_uw_bytes,
    input wire        rtb_rsv_ok,
    input wire        sch_order_ok,
    input wire        mtx_next_lane4,
    input wire [ 3:0] pt_rc_busy,
    input wire [ 3:0] pt_rc_fail,
    input wire        pt_done_valid,
    input wire [ 1:0] pt_done_tag,
    input wire        pt_done_good,
    input wire [ 3:0] pt_done_code,
    input wire [23:0] cycle_count_low,
    input wire        track_pick,
    input wire [15:0] cfg_thr_tick_cycles,
    input wire        thr_wr_valid,
    input wire [ 5:0] thr_wr_session,
    input wire [ 1:0] thr_wr_sel,
    input wire [15:0] thr_wr_data,
    input wire        thr_open_valid,
    input wire [ 5:0] thr_open_session,
    input wire [ 5:0] thr_rd_session,
    input wire [63:0] rtb_host_pending,
    input wire [63:0] rtb_host_behind,
    input wire        sch_thr_take,
    input wire [ 5:0] sch_thr_take_session,
    input wire        sch_thr_return,
    input wire        sch_thr_spend,
    input wire [63:0] sch_host_served,
    input wire        ins_evt_hold
);

  localparam [1:0] OP_ARM = 2'd0;
  localparam [3:0] ST_PROTOCOL = 4'd13;
  localparam [3:0] ST_REJ_TAG = 4'd8;

  wire        s_strat_ready;
  wire        m_strat_status_valid;
  wire [ 1:0] m_strat_status_tag;
  wire [15:0] m_strat_status_order_id;
  wire [ 5:0] m_strat_status_session;
  wire [ 3:0] m_strat_status_code;
  wire        ord_meta_rd_en;
  wire [ 8:0] ord_meta_rd_addr;
  wire [ 3:0] ord_tmpl_busy;
  wire [35:0] ord_tmpl_index;
  wire [ 5:0] ord_uw_session;
  wire        ord_rsv_req;
  wire [ 1:0] ord_rsv_count;
  wire        ord_rsv_release;
  wire [ 3:0] ord_rsv_release_count;
  wire        ord_pending;
  wire        ord_start;
  wire [ 1:0] ord_start_tag;
  wire [ 5:0] ord_start_session;
  wire [ 2:0] ord_start_tmpl;
  wire [ 8:0] ord_start_len;
  wire [15:0] ord_start_psum;
  wire        ord_start_lane4;
  wire        ord_blocked_valid;
  wire [ 5:0] ord_blocked_session;
  wire [63:0] ord_busy;
  wire        ord_evt_valid;
  wire [ 2:0] ord_evt_kind;
  wire [ 1:0] ord_evt_tag;
  wire [ 5:0] ord_evt_session;
  wire [15:0] ord_evt_order_id;
  wire [ 3:0] ord_evt_status;
  wire [ 2:0] ord_evt_template;
  wire [23:0] ord_evt_arm_time;
  wire        ord_fld_wr;
  wire [ 1:0] ord_fld_tag;
  wire [ 1:0] ord_fld_index;
  wire [63:0] ord_fld_value;
  wire        ord_open_req;
  wire [ 1:0] ord_open_tag;
  wire [ 5:0] ord_open_session;
  wire [15:0] ord_open_order_id;
  wire [ 3:0] ord_slot_commit;
  wire [ 3:0] ord_slot_kill;
  wire        thr_rd_en;
  wire        thr_rd_host;
  wire [ 9:0] thr_rd_burst;
  wire [15:0] thr_rd_period;
  wire [ 9:0] thr_rd_tokens;
  wire [63:0] thr_host_ok;

  mst_order_ctrl dut (.*);

  // ENVIRONMENT
  reg past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  // A frame is on the wire from its start until the patcher reports it done.
  reg [3:0] on_wire_reg = 4'd0;
  always @(posedge clk) begin
    if (rst) begin
      on_wire_reg <= 4'd0;
    end else begin
      if (pt_done_valid) on_wire_reg[pt_done_tag] <= 1'b0;
      if (ord_start) on_wire_reg[ord_start_tag] <= 1'b1;
    end
  end

  always @(*) begin
    if (!past_valid) assume (rst);
    assume (s_strat_session[5:1] == 5'd0);
    assume (eng_reset_session[5:1] == 5'd0);
    assume (s_strat_op != 2'd3);
    if (pt_done_valid) begin
      assume (on_wire_reg[pt_done_tag]);
      assume (pt_done_good || (pt_done_code >= 4'd1 && pt_done_code <= 4'd4));
    end
  end

  // PORT VIEW
  wire arm_accept = s_strat_valid && s_strat_ready && s_strat_op == OP_ARM;
  wire final_beat = m_strat_status_valid && m_strat_status_code != ST_PROTOCOL &&
      m_strat_status_code != ST_REJ_TAG;
  reg [15:0] arm_count_reg = 16'd0;
  always @(posedge clk) begin
    if (rst) arm_count_reg <= 16'd0;
    else if (arm_accept) arm_count_reg <= arm_count_reg + 1'b1;
  end

  // FINAL BEATS OWED PER TAG
  // Counting keeps the unbounded proof free of order ids, which the tracked order checks.
  reg [3:0] owed_count[0:3];
  reg [3:0] late_count[0:3];
  integer t;
  always @(posedge clk) begin
    for (t = 0; t < 4; t = t + 1) begin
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

  // TRACKED ORDER
  localparam [1:0] TRACK_IDLE = 2'd0;
  localparam [1:0] TRACK_OPEN = 2'd1;  // tag busy
  localparam [1:0] TRACK_CLOSING = 2'd2;  // tag freed, final beat due
  localparam [1:0] TRACK_DONE = 2'd3;  // final beat seen, tag not yet reused

  reg [1:0] track_state = TRACK_IDLE;
  reg [1:0] track_tag;
  reg [15:0] track_id;
  reg [3:0] track_wait;
  reg track_fresh;
  reg [3:0] track_ahead;  // final beats of older orders on the same tag still to come
  wire track_beat = final_beat && m_strat_status_tag == track_tag &&
      m_strat_status_order_id == track_id;

  always @(posedge clk) begin
    if (rst) begin
      track_state <= TRACK_IDLE;
    end else begin
      case (track_state)
        TRACK_IDLE: begin
          if (ord_meta_rd_en && track_pick) begin
            track_state <= TRACK_OPEN;
            track_tag   <= s_strat_tag;
            track_id    <= arm_count_reg;
            track_fresh <= 1'b1;
            track_ahead <= owed_count[s_strat_tag] - (final_beat && m_strat_status_tag == s_strat_tag);
          end
        end
        TRACK_OPEN: begin
          track_fresh <= 1'b0;
          if (final_beat && m_strat_status_tag == track_tag) track_ahead <= track_ahead - 4'd1;
          if (!ord_tmpl_busy[track_tag]) begin
            track_state <= TRACK_CLOSING;
            track_wait  <= 4'd0;
          end
        end
        TRACK_CLOSING: begin
          track_wait <= track_wait + 1'b1;
          if (final_beat && m_strat_status_tag == track_tag) track_ahead <= track_ahead - 4'd1;
          if (track_beat) track_state <= TRACK_DONE;
        end
        default: begin
          if (ord_meta_rd_en && s_strat_tag == track_tag) track_state <= TRACK_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (past_valid && !rst && BASE_CHECKS != 0) begin
      for (t = 0; t < 4; t = t + 1) begin
        if (COUNT_CHECKS != 0) begin
          assert (owed_count[t] <= 4'd9);
          assert (owed_count[t] >= {3'd0, ord_tmpl_busy[t]});
          if (final_beat && m_strat_status_tag == t)
            assert (owed_count[t] > {3'd0, ord_tmpl_busy[t]});
          assert (late_count[t] < STATUS_LATENCY);
        end
        if (!$past(rst) && ord_tmpl_busy[t] && !$past(ord_tmpl_busy[t]))
          assert ($past(ord_meta_rd_en && s_strat_tag == t));
      end
    end
  end

  // QUEUE CONTENTS
  // Final entries still queued per tag, which make the counts above inductive.
  reg [3:0] queued_final[0:3];
  reg [3:0] first_final[0:3];  // offset of the oldest queued final entry, 8 if none
  reg [2:0] busy_count;
  reg [2:0] slot_offset;
  reg [27:0] entry;
  integer k;
  always @(*) begin
    for (t = 0; t < 4; t = t + 1) begin
      queued_final[t] = 4'd0;
      first_final[t]  = 4'd8;
    end
    busy_count = 3'd0;
    for (t = 0; t < 4; t = t + 1) busy_count = busy_count + ord_tmpl_busy[t];
    for (k = 0; k < 8; k = k + 1) begin
      slot_offset = k[2:0] - dut.u_report.u_status.rd_ptr_reg;
      entry = dut.u_report.u_status.mem_reg[k];
      if ({1'b0, slot_offset} < dut.u_report.u_status.count_reg && entry[3:0] != ST_PROTOCOL &&
          entry[3:0] != ST_REJ_TAG) begin
        queued_final[entry[27:26]] = queued_final[entry[27:26]] + 4'd1;
        if ({1'b0, slot_offset} < first_final[entry[27:26]]) first_final[entry[27:26]] = {1'b0, slot_offset};
      end
    end
  end

  always @(posedge clk) begin
    if (past_valid && !rst && BASE_CHECKS != 0) begin
      assert ({1'b0, dut.status_count} + {2'b00, busy_count} <= 5'd8);
      assert (dut.u_report.u_status.wr_ptr_reg ==
          dut.u_report.u_status.rd_ptr_reg + dut.u_report.u_status.count_reg[2:0]);
      assert ((dut.state_reg[0] == 2'd1) + (dut.state_reg[1] == 2'd1) + (dut.state_reg[2] == 2'd1) +
          (dut.state_reg[3] == 2'd1) <= 1);
      if (COUNT_CHECKS != 0) begin
        for (t = 0; t < 4; t = t + 1) begin
          assert (owed_count[t] == {3'd0, ord_tmpl_busy[t]} + queued_final[t] +
              {3'd0, final_beat && m_strat_status_tag == t});
          if (!(final_beat && m_strat_status_tag == t) && queued_final[t] != 4'd0)
            assert (late_count[t] + first_final[t] <= STATUS_LATENCY - 2);
        end
      end
    end
  end

  // OWNERSHIP AND FINAL STATUS
  always @(posedge clk) begin
    if (past_valid && !rst && BASE_CHECKS != 0) begin
      assert (ord_meta_rd_en == (arm_accept && !ord_tmpl_busy[s_strat_tag]));
      if (track_state == TRACK_OPEN) begin
        if (track_fresh) assert (ord_tmpl_busy[track_tag]);
        if (ord_tmpl_busy[track_tag]) assert (!(ord_meta_rd_en && s_strat_tag == track_tag));
        if (TRACK_CHECKS != 0) assert (!track_beat);
      end
      if (TRACK_CHECKS != 0) begin
        if (track_state == TRACK_CLOSING) begin
          assert (track_wait < STATUS_LATENCY);
          if (final_beat && m_strat_status_tag == track_tag) assert (track_beat == (track_ahead == 4'd0));
        end
        if (track_state == TRACK_DONE) assert (!track_beat);
      end
    end
  end

  // STATUS QUEUE
  always @(posedge clk) begin
    if (past_valid && !rst && BASE_CHECKS != 0) begin
      assert (!dut.u_report.u_status.dropped);
      assert (!dut.status_overflow);
      assert (dut.status_count <= 4'd8);
      assert (s_strat_ready == (dut.status_count <= 4'd3 && dut.evt_count <= 5'd8));
      assert (!dut.u_report.g_events.u_events.dropped);
    end
  end

  // THROTTLE CHECK AND TOKEN OWNERS
  // The throttle's answer is free, so these hold for every answer that it can give.
  reg [3:0] took_reg = 4'd0;
  always @(posedge clk) begin
    if (rst) took_reg <= 4'd0;
    else
      took_reg <= (took_reg & ~dut.thr_slot_end) |
          (dut.thr_chk_take ? (4'b0001 << dut.arming_tag) : 4'b0000);
  end

  always @(posedge clk) begin
    if (past_valid && !rst && BASE_CHECKS != 0) begin
      if (dut.thr_chk_take) assert (dut.arming_any && dut.arm_ok && !dut.thr_throttled);
      if (dut.arming_any && dut.thr_throttled) assert (!ord_rsv_req && !ord_open_req);
      assert (took_reg == (ord_tmpl_busy & ~dut.slot_arming));
      assert ((dut.thr_slot_end & ~took_reg) == 4'd0);
      assert ((dut.thr_slot_end_sent & ~dut.thr_slot_end) == 4'd0);
      if ($past(!rst && ins_evt_hold && ord_evt_valid)) begin
        assert (ord_evt_valid && ord_evt_kind == $past(ord_evt_kind));
        assert (ord_evt_tag == $past(ord_evt_tag) && ord_evt_order_id == $past(ord_evt_order_id));
      end
    end
  end

  // RULES AS WRITTEN
  // The strategy sees a tag busy until its final status beat, and PROTOCOL carries order id 0.
  reg [3:0] spec_busy_reg = 4'd0;
  reg [3:0] spec_used_reg = 4'd0;  // tags armed since reset
  generate
    if (SPEC_CHECKS != 0) begin : g_spec
      always @(posedge clk) begin
        if (rst) begin
          spec_busy_reg <= 4'd0;
          spec_used_reg <= 4'd0;
        end else begin
          if (final_beat) spec_busy_reg[m_strat_status_tag] <= 1'b0;
          if (ord_meta_rd_en) spec_busy_reg[s_strat_tag] <= 1'b1;
          if (arm_accept) spec_used_reg[s_strat_tag] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (past_valid && !rst) begin
          if (SPEC_CHECKS[1] && m_strat_status_valid && m_strat_status_code == ST_PROTOCOL &&
              !spec_used_reg[m_strat_status_tag])
            assert (m_strat_status_order_id == 16'd0);
        end
      end

      // Helper invariants: a tag unused since reset holds id 0, is free, and owns no queued entry.
      reg [27:0] spec_entry;
      reg [ 2:0] spec_offset;
      integer    s;
      always @(posedge clk) begin
        if (past_valid && !rst && SPEC_CHECKS[1]) begin
          assert (dut.u_report.u_status.count_reg <= 4'd8);
          assert (dut.u_report.u_status.wr_ptr_reg ==
              dut.u_report.u_status.rd_ptr_reg + dut.u_report.u_status.count_reg[2:0]);
          for (s = 0; s < 4; s = s + 1) begin
            if (!spec_used_reg[s]) begin
              assert (dut.order_id_reg[s] == 16'd0);
              assert (dut.state_reg[s] == 2'd0);
            end
          end
          for (s = 0; s < 8; s = s + 1) begin
            spec_offset = s[2:0] - dut.u_report.u_status.rd_ptr_reg;
            spec_entry  = dut.u_report.u_status.mem_reg[s];
            if ({1'b0, spec_offset} < dut.u_report.u_status.count_reg &&
                !spec_used_reg[spec_entry[27:26]])
              assert (spec_entry[25:10] == 16'd0);
          end
          if (m_strat_status_valid && !spec_used_reg[m_strat_status_tag])
            assert (m_strat_status_order_id == 16'd0);
        end
      end
    end
  endgenerate

  // COVER
  always @(posedge clk) begin
    if (past_valid && !rst) begin
      cover (track_state == TRACK_DONE);
      cover (dut.status_count >= 4'd5);
      cover (ord_tmpl_busy == 4'hf && ord_start);
      cover (m_strat_status_valid && m_strat_status_code == 4'd14);
    end
  end

endmodule
