// Final status queue to the strategy port and order event queue to the instrumentation.
module mst_order_report #(
    parameter integer INSTR_EN     = 1,
    parameter integer STATUS_DEPTH = 8,
    parameter integer EVT_DEPTH    = 16
) (
    input wire clk,
    input wire rst,

    // SLOT FINALS OF EVERY OUTCOME
    input wire [  2:0] outcome,              // the outcome that holds
    input wire [ 31:0] outcome_final_valid,  // outcome k in bits 4k+3:4k
    input wire [127:0] outcome_final_code,   // slot i of outcome k in bits 16k+4i+3:16k+4i
    input wire [ 63:0] order_id,             // slot i in bits 16i+15:16i
    input wire [ 23:0] session,              // slot i in bits 6i+5:6i
    input wire [ 11:0] tmpl,                 // slot i in bits 3i+2:3i

    // BEAT
    input wire [ 1:0] tag,
    input wire        beat_rej_tag,
    input wire [ 7:0] outcome_beat_protocol,
    input wire [ 7:0] outcome_beat_commit,
    input wire [ 5:0] beat_session,
    input wire [ 2:0] beat_template,
    input wire [15:0] order_count,

    // ARM RESOLUTION
    input wire       arm_event,
    input wire [1:0] arming_tag,
    input wire [3:0] arm_commit,
    input wire [3:0] arm_abort,

    input wire [23:0] cycle_count_low,
    input wire        evt_hold,         // the presented event is not taken in this cycle

    // STATUS QUEUE
    output wire                              m_strat_status_valid,
    output wire [                       1:0] m_strat_status_tag,
    output wire [                      15:0] m_strat_status_order_id,
    output wire [                       5:0] m_strat_status_session,
    output wire [                       3:0] m_strat_status_code,
    output wire [$clog2(STATUS_DEPTH+1)-1:0] status_count,
    output wire                              status_overflow,

    // EVENT QUEUE
    output wire                           ord_evt_valid,
    output wire [                    2:0] ord_evt_kind,
    output wire [                    1:0] ord_evt_tag,
    output wire [                    5:0] ord_evt_session,
    output wire [                   15:0] ord_evt_order_id,
    output wire [                    3:0] ord_evt_status,
    output wire [                    2:0] ord_evt_template,
    output wire [                   23:0] ord_evt_arm_time,
    output wire [$clog2(EVT_DEPTH+1)-1:0] evt_count,         // queue and its input stage
    output wire                           evt_overflow
);

  `include "mst_defs.vh"

  localparam integer SLOTS = MST_SLOTS;
  localparam integer STATUS_W = MST_TAG_W + MST_ORDER_ID_W + MST_SESSION_W + MST_STATUS_W;
  localparam integer EVT_BODY_W = 3 + MST_TMPL_W + STATUS_W;
  localparam integer EVT_W = MST_ARM_TIME_W + EVT_BODY_W;
  localparam integer STATUS_PUSH = SLOTS + 1;
  localparam integer EVT_PUSH = SLOTS + 3;
  localparam integer EVT_COUNT_W = $clog2(EVT_DEPTH + 1);

  // EVENT QUEUE LANES, IN QUEUE ORDER
  // Finals come before the beat's own event, as in the status queue.
  localparam integer EVT_ARM_LANE = 0;
  localparam integer EVT_ARM_COMMIT_LANE = 1;
  localparam integer EVT_FINAL_LANE = 2;
  localparam integer EVT_BEAT_LANE = SLOTS + 2;

  // EVENT KINDS
  localparam [2:0] EVT_ARM = 3'd0;
  localparam [2:0] EVT_COMMIT = 3'd1;
  localparam [2:0] EVT_ABORT = 3'd2;
  localparam [2:0] EVT_MISS = 3'd3;
  localparam [2:0] EVT_SENT = 3'd4;
  localparam [2:0] EVT_REJECT = 3'd5;

  // QUEUE LANES OF EVERY OUTCOME
  localparam integer OUTCOMES = 8;

  reg [OUTCOMES*STATUS_PUSH-1:0] status_push;
  reg [OUTCOMES*STATUS_PUSH*STATUS_W-1:0] status_data;
  reg [OUTCOMES*EVT_PUSH-1:0] evt_push;
  reg [OUTCOMES*EVT_PUSH*EVT_W-1:0] evt_data;
  reg [3:0] beat_code;
  reg [2:0] final_kind;
  reg [SLOTS-1:0] final_valid;
  reg [SLOTS*MST_STATUS_W-1:0] final_code;
  reg beat_protocol;
  reg beat_commit;
  integer set;
  integer status_base;
  integer evt_base;
  integer i;

  // RECORDS OF THE BEAT'S SLOT AND THE ARMING SLOT
  reg [MST_ORDER_ID_W-1:0] tag_order_id;
  reg [MST_TMPL_W-1:0] tag_tmpl;
  reg [MST_SESSION_W-1:0] tag_session;
  reg [MST_ORDER_ID_W-1:0] arming_order_id;
  reg [MST_TMPL_W-1:0] arming_tmpl;
  reg [MST_SESSION_W-1:0] arming_session;
  always @(*) begin
    tag_order_id = {MST_ORDER_ID_W{1'b0}};
    tag_tmpl = {MST_TMPL_W{1'b0}};
    tag_session = {MST_SESSION_W{1'b0}};
    arming_order_id = {MST_ORDER_ID_W{1'b0}};
    arming_tmpl = {MST_TMPL_W{1'b0}};
    arming_session = {MST_SESSION_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (tag == i[1:0]) begin
        tag_order_id = order_id[i*MST_ORDER_ID_W+:MST_ORDER_ID_W];
        tag_tmpl = tmpl[i*MST_TMPL_W+:MST_TMPL_W];
        tag_session = session[i*MST_SESSION_W+:MST_SESSION_W];
      end
      if (arming_tag == i[1:0]) begin
        arming_order_id = order_id[i*MST_ORDER_ID_W+:MST_ORDER_ID_W];
        arming_tmpl = tmpl[i*MST_TMPL_W+:MST_TMPL_W];
        arming_session = session[i*MST_SESSION_W+:MST_SESSION_W];
      end
    end
  end

  // A rejected ARM's record carries the edge of the ARM. The beat's own events are decided on
  // that edge, whose count is one above the counter's value now, and the arm resolution on the
  // next edge, whose count is the counter's value now.
  wire [MST_ARM_TIME_W-1:0] beat_edge_time = cycle_count_low + 1'b1;
  wire [MST_ARM_TIME_W-1:0] arm_edge_time = cycle_count_low;

  always @(*) begin
    for (set = 0; set < OUTCOMES; set = set + 1) begin
      final_valid = outcome_final_valid[set*SLOTS+:SLOTS];
      final_code = outcome_final_code[set*SLOTS*MST_STATUS_W+:SLOTS*MST_STATUS_W];
      beat_protocol = outcome_beat_protocol[set];
      beat_commit = outcome_beat_commit[set];
      status_base = set * STATUS_PUSH;
      evt_base = set * EVT_PUSH;

      for (i = 0; i < SLOTS; i = i + 1) begin
        status_push[status_base+i] = final_valid[i];
        status_data[(status_base+i)*STATUS_W+:STATUS_W] = {
          i[1:0],
          order_id[i*MST_ORDER_ID_W+:MST_ORDER_ID_W],
          session[i*MST_SESSION_W+:MST_SESSION_W],
          final_code[i*MST_STATUS_W+:MST_STATUS_W]
        };
        case (final_code[i*MST_STATUS_W+:MST_STATUS_W])
          MST_ST_SENT: final_kind = EVT_SENT;
          MST_ST_LATE_MISS: final_kind = EVT_MISS;
          MST_ST_ABORTED, MST_ST_RANGE, MST_ST_SESS_RESET: final_kind = EVT_ABORT;
          default: final_kind = EVT_REJECT;
        endcase
        evt_push[evt_base+EVT_FINAL_LANE+i] = final_valid[i];
        evt_data[(evt_base+EVT_FINAL_LANE+i)*EVT_W+:EVT_W] = {
          arm_edge_time,
          final_kind,
          tmpl[i*MST_TMPL_W+:MST_TMPL_W],
          status_data[(status_base+i)*STATUS_W+:STATUS_W]
        };
      end

      beat_code = beat_rej_tag ? MST_ST_REJ_TAG : MST_ST_PROTOCOL;
      status_push[status_base+SLOTS] = beat_rej_tag || beat_protocol;
      status_data[(status_base+SLOTS)*STATUS_W+:STATUS_W] = {
        tag, beat_rej_tag ? order_count : tag_order_id, beat_session, beat_code
      };

      evt_push[evt_base+EVT_BEAT_LANE] = status_push[status_base+SLOTS] || beat_commit;
      evt_data[(evt_base+EVT_BEAT_LANE)*EVT_W+:EVT_W] = status_push[status_base+SLOTS] ?
          {beat_edge_time, EVT_REJECT, beat_rej_tag ? beat_template : tag_tmpl,
           status_data[(status_base+SLOTS)*STATUS_W+:STATUS_W]} :
          {beat_edge_time, EVT_COMMIT, tag_tmpl, tag, tag_order_id, tag_session, MST_ST_SENT};

      // A commit that rode on the ARM is an event of its own, after the arm, unless an abort
      // rode with it.
      evt_push[evt_base+EVT_ARM_LANE] = arm_event;
      evt_data[(evt_base+EVT_ARM_LANE)*EVT_W+:EVT_W] = {
        arm_edge_time,
        EVT_ARM,
        arming_tmpl,
        arming_tag,
        arming_order_id,
        arming_session,
        MST_ST_SENT
      };
      evt_push[evt_base+EVT_ARM_COMMIT_LANE] = arm_event && arm_commit[arming_tag] &&
          !arm_abort[arming_tag];
      evt_data[(evt_base+EVT_ARM_COMMIT_LANE)*EVT_W+:EVT_W] = {
        arm_edge_time,
        EVT_COMMIT,
        arming_tmpl,
        arming_tag,
        arming_order_id,
        arming_session,
        MST_ST_SENT
      };
    end
  end

  // STATUS QUEUE
  mst_order_status_queue #(
      .WIDTH(STATUS_W),
      .DEPTH(STATUS_DEPTH),
      .PUSH (STATUS_PUSH),
      .SETS (OUTCOMES)
  ) u_status (
      .clk(clk),
      .rst(rst),
      .push_valid(status_push),
      .push_data(status_data),
      .push_set(outcome),
      .m_valid(m_strat_status_valid),
      .m_data({
        m_strat_status_tag, m_strat_status_order_id, m_strat_status_session, m_strat_status_code
      }),
      .count(status_count),
      .overflow(status_overflow)
  );

  generate
    if (INSTR_EN != 0) begin : g_events
      // EVENT INPUT STAGE
      // The lanes are registered before the queue to keep the slot logic off its write decode.
      // Staged events count as queued in the ready rule, so the bound on the queue still holds.
      reg [EVT_PUSH-1:0] evt_push_reg;
      reg [EVT_PUSH*EVT_W-1:0] evt_data_reg;
      reg [EVT_COUNT_W-1:0] evt_staged_reg;
      reg [OUTCOMES*EVT_COUNT_W-1:0] evt_staged_next;
      wire [EVT_COUNT_W-1:0] evt_queue_count;
      integer lane;

      // Every outcome is counted, and the outcome picks the lanes and the count last. The lanes
      // are counted as a thermometer and decoded with gates, because synthesis would share one
      // adder among the outcomes and put it behind the select.
      reg [EVT_PUSH+1:0] evt_fill;  // bit n: n or more lanes pushed
      always @(*) begin
        for (set = 0; set < OUTCOMES; set = set + 1) begin
          evt_fill = {{(EVT_PUSH + 1) {1'b0}}, 1'b1};
          for (lane = 0; lane < EVT_PUSH; lane = lane + 1) begin
            if (evt_push[set*EVT_PUSH+lane]) evt_fill = {evt_fill[EVT_PUSH:0], 1'b1};
          end
          evt_staged_next[set*EVT_COUNT_W+:EVT_COUNT_W] = {EVT_COUNT_W{1'b0}};
          for (lane = 1; lane <= EVT_PUSH; lane = lane + 1) begin
            if (evt_fill[lane] && !evt_fill[lane+1]) begin
              evt_staged_next[set*EVT_COUNT_W+:EVT_COUNT_W] =
                  evt_staged_next[set*EVT_COUNT_W+:EVT_COUNT_W] | lane[EVT_COUNT_W-1:0];
            end
          end
        end
      end

      reg [EVT_PUSH-1:0] evt_push_pick;
      reg [EVT_PUSH*EVT_W-1:0] evt_data_pick;
      reg [EVT_COUNT_W-1:0] evt_staged_pick;
      always @(*) begin
        evt_push_pick   = {EVT_PUSH{1'b0}};
        evt_data_pick   = {EVT_PUSH * EVT_W{1'b0}};
        evt_staged_pick = {EVT_COUNT_W{1'b0}};
        for (set = 0; set < OUTCOMES; set = set + 1) begin
          if (outcome == set[2:0]) begin
            evt_push_pick   = evt_push[set*EVT_PUSH+:EVT_PUSH];
            evt_data_pick   = evt_data[set*EVT_PUSH*EVT_W+:EVT_PUSH*EVT_W];
            evt_staged_pick = evt_staged_next[set*EVT_COUNT_W+:EVT_COUNT_W];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          evt_push_reg   <= {EVT_PUSH{1'b0}};
          evt_staged_reg <= {EVT_COUNT_W{1'b0}};
        end else begin
          evt_push_reg   <= evt_push_pick;
          evt_staged_reg <= evt_staged_pick;
        end
      end

      always @(posedge clk) begin
        evt_data_reg <= evt_data_pick;
      end

      assign evt_count = evt_queue_count + evt_staged_reg;

      mst_order_mpq #(
          .WIDTH(EVT_W),
          .DEPTH(EVT_DEPTH),
          .PUSH (EVT_PUSH)
      ) u_events (
          .clk(clk),
          .rst(rst),
          .push_valid(evt_push_reg),
          .push_data(evt_data_reg),
          .hold(evt_hold),
          .m_valid(ord_evt_valid),
          .m_data({
            ord_evt_arm_time,
            ord_evt_kind,
            ord_evt_template,
            ord_evt_tag,
            ord_evt_order_id,
            ord_evt_session,
            ord_evt_status
          }),
          .count(evt_queue_count),
          .overflow(evt_overflow)
      );
    end else begin : g_no_events
      assign ord_evt_valid    = 1'b0;
      assign ord_evt_arm_time = {MST_ARM_TIME_W{1'b0}};
      assign ord_evt_kind     = 3'd0;
      assign ord_evt_template = {MST_TMPL_W{1'b0}};
      assign ord_evt_tag      = 2'd0;
      assign ord_evt_order_id = {MST_ORDER_ID_W{1'b0}};
      assign ord_evt_session  = {MST_SESSION_W{1'b0}};
      assign ord_evt_status   = {MST_STATUS_W{1'b0}};
      assign evt_count        = {EVT_COUNT_W{1'b0}};
      assign evt_overflow     = 1'b0;

      /* verilator lint_off UNUSEDSIGNAL */
      wire events_unused = ^{evt_push, evt_data, cycle_count_low, evt_hold};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
