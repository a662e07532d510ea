// Instrumentation: order timestamps, per-session counters and the trace buffer.
module mst_instr (
    input wire        clk,
    input wire        rst,
    input wire [63:0] cycle_count, // free-running, from the register file

    // ORDER EVENTS
    input  wire        ord_evt_valid,
    input  wire [ 2:0] ord_evt_kind,
    input  wire [ 1:0] ord_evt_tag,
    input  wire [ 5:0] ord_evt_session,
    input  wire [15:0] ord_evt_order_id,
    input  wire [ 3:0] ord_evt_status,
    input  wire [ 2:0] ord_evt_template,
    input  wire [23:0] ord_evt_arm_time,   // low bits of the edge of the ARM
    input  wire        ord_open_req,
    input  wire        rtb_rsv_ok,
    input  wire [ 1:0] ord_open_tag,
    input  wire [ 5:0] ord_open_session,
    input  wire [15:0] ord_open_order_id,
    output wire        ins_evt_hold,       // the presented order event is not taken in this cycle

    // PATCH POINT AND MAC
    input wire       pt_valid,
    input wire       pt_first,
    input wire       pt_copy,
    input wire [1:0] pt_tag,
    input wire       mtx_eof_stb,
    input wire       mtx_eof_good,

    // TRANSMIT EVENTS
    input wire       bld_txe_valid,
    input wire [2:0] bld_txe_kind,
    input wire [5:0] bld_txe_session,

    // REGISTER BUS
    input  wire        reg_req,
    input  wire        reg_we,
    input  wire [19:0] reg_addr,
    input  wire [31:0] reg_wdata,
    input  wire [ 3:0] reg_wstrb,
    input  wire        reg_sel_counter,
    input  wire        reg_sel_trace,
    output wire        counter_reg_ack,
    output wire [31:0] counter_reg_rdata,
    output wire        counter_reg_err,
    output wire        trace_reg_ack,
    output wire [31:0] trace_reg_rdata,
    output wire        trace_reg_err,

    // ORDER RECORDS
    output wire        ins_rec_valid,
    input  wire        ins_rec_ready,
    output wire [15:0] ins_rec_order_id,
    output wire [ 5:0] ins_rec_session,
    output wire [ 2:0] ins_rec_template,
    output wire [ 3:0] ins_rec_status,
    output wire [63:0] ins_rec_arm_ts,
    output wire [63:0] ins_rec_first_ts,
    output wire [63:0] ins_rec_last_ts
);

  `include "mst_defs.vh"

  localparam integer TIME_W = MST_TIME_W;
  localparam integer FRAMES = 4;  // frames between the patch point and the pins
  localparam integer FRAME_PTR_W = 2;
  localparam integer CONTEXTS = 2;  // orders per tag still waiting for their final event
  localparam integer CONTEXT_W = 1;
  localparam integer CTX_INDEX_W = MST_TAG_W + CONTEXT_W;
  localparam integer CTX_ALL = MST_SLOTS * CONTEXTS;
  localparam integer RECORDS = 4;
  localparam integer RECORD_PTR_W = 2;

  // ORDER EVENT KINDS AND TRACE TYPES
  localparam [2:0] KIND_ARM = 3'd0;
  localparam [2:0] KIND_ABORT = 3'd2;
  localparam [2:0] KIND_LATE_MISS = 3'd3;
  localparam [2:0] KIND_SENT = 3'd4;
  localparam [2:0] KIND_REJECT = 3'd5;
  localparam [3:0] TYPE_FIRST_WORD = 4'd6;
  localparam [3:0] TYPE_LAST_WORD = 4'd7;
  localparam [3:0] TYPE_RETX = 4'd8;

  // PREVIOUS CYCLE
  reg [TIME_W-1:0] cycle_prev_reg;

  always @(posedge clk) begin
    if (rst) begin
      cycle_prev_reg <= {TIME_W{1'b0}};
    end else begin
      cycle_prev_reg <= cycle_count;
    end
  end

  // INPUT REGISTERS
  // Every input is registered once. An event pulse marks the edge before it, so its time is
  // cycle_prev_reg here. The patch-point word is loaded into the MAC on the edge after it is
  // seen, so first-word times use cycle_count. The event queue keeps its head on ord_evt_valid
  // under the hold, and an open needs the buffer's rtb_rsv_ok as well, so both valids are
  // qualified here, in front of their registers.
  reg                      ord_valid_reg;
  reg [               2:0] ord_kind_reg;
  reg [     MST_TAG_W-1:0] ord_tag_reg;
  reg [ MST_SESSION_W-1:0] ord_session_reg;
  reg [MST_ORDER_ID_W-1:0] ord_order_id_reg;
  reg [  MST_STATUS_W-1:0] ord_status_reg;
  reg [    MST_TMPL_W-1:0] ord_template_reg;
  reg [MST_ARM_TIME_W-1:0] ord_arm_time_reg;
  reg                      open_valid_reg;
  reg [     MST_TAG_W-1:0] open_tag_reg;
  reg [ MST_SESSION_W-1:0] open_session_reg;
  reg [MST_ORDER_ID_W-1:0] open_order_id_reg;
  reg                      first_valid_reg;
  reg                      first_order_reg;
  reg [     MST_TAG_W-1:0] first_tag_reg;
  reg                      eof_valid_reg;
  reg                      eof_good_reg;
  reg                      retx_valid_reg;
  reg [ MST_SESSION_W-1:0] retx_session_reg;

  always @(posedge clk) begin
    if (rst) begin
      ord_valid_reg   <= 1'b0;
      open_valid_reg  <= 1'b0;
      first_valid_reg <= 1'b0;
      eof_valid_reg   <= 1'b0;
      retx_valid_reg  <= 1'b0;
    end else begin
      ord_valid_reg   <= ord_evt_valid & ~ins_evt_hold;
      open_valid_reg  <= ord_open_req & rtb_rsv_ok;
      first_valid_reg <= pt_valid & pt_first;
      eof_valid_reg   <= mtx_eof_stb;
      retx_valid_reg  <= bld_txe_valid & (bld_txe_kind == MST_TXE_RETX);
    end
  end

  always @(posedge clk) begin
    ord_kind_reg     <= ord_evt_kind;
    ord_tag_reg      <= ord_evt_tag;
    ord_session_reg  <= ord_evt_session;
    ord_order_id_reg <= ord_evt_order_id;
    ord_status_reg   <= ord_evt_status;
    ord_template_reg <= ord_evt_template;
    ord_arm_time_reg <= ord_evt_arm_time;
    open_tag_reg     <= ord_open_tag;
    open_session_reg <= ord_open_session;
    open_order_id_reg <= ord_open_order_id;
    first_order_reg  <= pt_copy;
    first_tag_reg    <= pt_tag;
    eof_good_reg     <= mtx_eof_good;
    retx_session_reg <= bld_txe_session;
  end

  wire ord_arm = ord_valid_reg & (ord_kind_reg == KIND_ARM);
  wire ord_final_kind = ord_valid_reg & ((ord_kind_reg == KIND_ABORT) |
      (ord_kind_reg == KIND_LATE_MISS) | (ord_kind_reg == KIND_SENT));
  // A PROTOCOL beat is refused without an order of its own, so it gets no record.
  wire ord_reject = ord_valid_reg & (ord_kind_reg == KIND_REJECT) &
      (ord_status_reg != MST_ST_PROTOCOL);
  wire first_order = first_valid_reg & first_order_reg;

  // ORDER CONTEXTS
  // Order events leave order control through a queue and can lag the wire by several cycles.
  // A context is therefore opened by the arm decision (ord_open), takes the frame times as they
  // happen, and is closed by its final event. Final events of one tag keep arm order, so each
  // tag has a ring of two contexts.
  reg [CTX_ALL-1:0] ctx_valid_reg;
  reg [CTX_ALL-1:0] ctx_started_reg;
  reg [CTX_ALL-1:0] ctx_ended_reg;
  reg [CTX_ALL-1:0] ctx_final_reg;
  reg [TIME_W-1:0] ctx_arm_ts_reg[0:CTX_ALL-1];
  reg [TIME_W-1:0] ctx_first_ts_reg[0:CTX_ALL-1];
  reg [TIME_W-1:0] ctx_last_ts_reg[0:CTX_ALL-1];
  reg [MST_ORDER_ID_W-1:0] ctx_order_id_reg[0:CTX_ALL-1];
  reg [MST_SESSION_W-1:0] ctx_session_reg[0:CTX_ALL-1];
  reg [MST_TMPL_W-1:0] ctx_template_reg[0:CTX_ALL-1];
  reg [MST_STATUS_W-1:0] ctx_status_reg[0:CTX_ALL-1];
  reg [CONTEXT_W-1:0] open_ptr_reg[0:MST_SLOTS-1];
  reg [CONTEXT_W-1:0] arm_ptr_reg[0:MST_SLOTS-1];
  reg [CONTEXT_W-1:0] final_ptr_reg[0:MST_SLOTS-1];
  reg [31:0] ctx_overflow_reg;

  // FRAMES IN FLIGHT
  // One entry per frame from its first word at the patch point to its terminate word at the
  // pins, so a terminate pulse always belongs to the oldest entry.
  reg [FRAMES-1:0] frame_order_reg;
  reg [CTX_INDEX_W-1:0] frame_ctx_reg[0:FRAMES-1];
  reg [FRAME_PTR_W-1:0] frame_head_reg;
  reg [FRAME_PTR_W-1:0] frame_tail_reg;
  reg [FRAME_PTR_W:0] frame_count_reg;

  // CONTEXT SELECTION
  wire [CTX_INDEX_W-1:0] open_ctx = {open_tag_reg, open_ptr_reg[open_tag_reg]};
  wire [CTX_INDEX_W-1:0] arm_ctx = {ord_tag_reg, arm_ptr_reg[ord_tag_reg]};
  wire [CTX_INDEX_W-1:0] final_ctx = {ord_tag_reg, final_ptr_reg[ord_tag_reg]};
  wire [CTX_INDEX_W-1:0] first_ctx = {
    first_tag_reg, open_ptr_reg[first_tag_reg] - {{(CONTEXT_W - 1) {1'b0}}, 1'b1}
  };
  wire [CTX_INDEX_W-1:0] head_ctx = frame_ctx_reg[frame_head_reg];

  // An ARM that a session reset ends at its check opens no context and sends no arm event, so
  // its abort comes while the tag's arm and final pointers are equal. It is recorded from its
  // event, as a rejected ARM is, and leaves the context of a later ARM on the tag alone.
  wire ord_reset_at_check = ord_valid_reg & (ord_kind_reg == KIND_ABORT) &
      (ord_status_reg == MST_ST_SESS_RESET) &
      (arm_ptr_reg[ord_tag_reg] == final_ptr_reg[ord_tag_reg]);

  // A final event with no open context of its tag is counted and traced but closes nothing.
  wire ord_final = ord_final_kind & ~ord_reset_at_check & ctx_valid_reg[final_ctx];
  wire eof_pop = eof_valid_reg & (frame_count_reg != {(FRAME_PTR_W + 1) {1'b0}});
  wire head_order = frame_order_reg[frame_head_reg];
  wire end_now = eof_pop & head_order;
  wire start_now = first_order & (first_ctx == final_ctx);
  wire started_at_final = ctx_started_reg[final_ctx] | start_now;
  wire ended_at_final = ctx_ended_reg[final_ctx] | (end_now & (head_ctx == final_ctx));

  // RECORDS FROM ORDER EVENTS AND FROM TERMINATE WORDS
  // A final event closes an order that never started or whose frame has ended, and a terminate
  // word closes one whose final event came first.
  wire final_closes = ord_final & (~started_at_final | ended_at_final);
  wire event_record = ord_reject | ord_reset_at_check | final_closes;
  wire frame_record = end_now & ctx_final_reg[head_ctx];

  // The event of a refused ARM may have waited in order control's queue, so its arm time is
  // rebuilt from the low bits that it carries, which are exact for a wait below 2^24 cycles.
  wire arm_time_wrapped = ord_arm_time_reg > cycle_prev_reg[MST_ARM_TIME_W-1:0];
  wire [TIME_W-MST_ARM_TIME_W-1:0] arm_time_high = cycle_prev_reg[TIME_W-1:MST_ARM_TIME_W] -
      {{(TIME_W - MST_ARM_TIME_W - 1) {1'b0}}, arm_time_wrapped};
  wire [TIME_W-1:0] reject_arm_ts = {arm_time_high, ord_arm_time_reg};

  reg [TIME_W-1:0] event_arm_ts;
  reg [TIME_W-1:0] event_first_ts;
  reg [TIME_W-1:0] event_last_ts;

  always @(*) begin
    event_arm_ts   = reject_arm_ts;
    event_first_ts = {TIME_W{1'b0}};
    event_last_ts  = {TIME_W{1'b0}};
    if (ord_final) begin
      event_arm_ts = ctx_arm_ts_reg[final_ctx];
      if (ctx_started_reg[final_ctx]) begin
        event_first_ts = ctx_first_ts_reg[final_ctx];
        event_last_ts  = ctx_ended_reg[final_ctx] ? ctx_last_ts_reg[final_ctx] : cycle_prev_reg;
      end
    end
  end

  // CONTEXT AND FRAME UPDATES
  integer tag;

  always @(posedge clk) begin
    if (rst) begin
      ctx_valid_reg    <= {CTX_ALL{1'b0}};
      ctx_final_reg    <= {CTX_ALL{1'b0}};
      ctx_overflow_reg <= 32'd0;
      for (tag = 0; tag < MST_SLOTS; tag = tag + 1) begin
        open_ptr_reg[tag]  <= {CONTEXT_W{1'b0}};
        arm_ptr_reg[tag]   <= {CONTEXT_W{1'b0}};
        final_ptr_reg[tag] <= {CONTEXT_W{1'b0}};
      end
      frame_head_reg  <= {FRAME_PTR_W{1'b0}};
      frame_tail_reg  <= {FRAME_PTR_W{1'b0}};
      frame_count_reg <= {(FRAME_PTR_W + 1) {1'b0}};
    end else begin
      if (open_valid_reg) begin
        if (ctx_valid_reg[open_ctx]) ctx_overflow_reg <= ctx_overflow_reg + 32'd1;
        ctx_valid_reg[open_ctx] <= 1'b1;
        ctx_started_reg[open_ctx] <= 1'b0;
        ctx_ended_reg[open_ctx] <= 1'b0;
        ctx_final_reg[open_ctx] <= 1'b0;
        ctx_arm_ts_reg[open_ctx] <= cycle_prev_reg;
        ctx_session_reg[open_ctx] <= open_session_reg;
        ctx_order_id_reg[open_ctx] <= open_order_id_reg;
        open_ptr_reg[open_tag_reg] <= open_ptr_reg[open_tag_reg] + {{(CONTEXT_W - 1) {1'b0}}, 1'b1};
      end

      if (ord_arm) begin
        ctx_order_id_reg[arm_ctx] <= ord_order_id_reg;
        ctx_template_reg[arm_ctx] <= ord_template_reg;
        arm_ptr_reg[ord_tag_reg]  <= arm_ptr_reg[ord_tag_reg] + {{(CONTEXT_W - 1) {1'b0}}, 1'b1};
      end

      if (first_valid_reg) begin
        frame_order_reg[frame_tail_reg] <= first_order_reg;
        frame_ctx_reg[frame_tail_reg] <= first_ctx;
        frame_tail_reg <= frame_tail_reg + {{(FRAME_PTR_W - 1) {1'b0}}, 1'b1};
        if (first_order_reg) begin
          ctx_started_reg[first_ctx]  <= 1'b1;
          ctx_first_ts_reg[first_ctx] <= cycle_count;
        end
      end

      if (end_now) begin
        ctx_ended_reg[head_ctx]   <= 1'b1;
        ctx_last_ts_reg[head_ctx] <= cycle_prev_reg;
        if (frame_record) ctx_valid_reg[head_ctx] <= 1'b0;
      end
      if (eof_pop) frame_head_reg <= frame_head_reg + {{(FRAME_PTR_W - 1) {1'b0}}, 1'b1};

      // The final event carries the order as order control knows it, which overrides the arm.
      if (ord_final) begin
        ctx_final_reg[final_ctx] <= 1'b1;
        ctx_status_reg[final_ctx] <= ord_status_reg;
        ctx_order_id_reg[final_ctx] <= ord_order_id_reg;
        ctx_session_reg[final_ctx] <= ord_session_reg;
        ctx_template_reg[final_ctx] <= ord_template_reg;
        final_ptr_reg[ord_tag_reg] <= final_ptr_reg[ord_tag_reg] + {{(CONTEXT_W - 1) {1'b0}}, 1'b1};
        if (final_closes) ctx_valid_reg[final_ctx] <= 1'b0;
      end

      case ({
        first_valid_reg, eof_pop
      })
        2'b10:   frame_count_reg <= frame_count_reg + {{FRAME_PTR_W{1'b0}}, 1'b1};
        2'b01:   frame_count_reg <= frame_count_reg - {{FRAME_PTR_W{1'b0}}, 1'b1};
        default: ;
      endcase
    end
  end

  // RECORD QUEUE
  // Two records can close in one cycle and one leaves per transfer that the DMA takes. A full
  // queue drops and counts, so a slow event ring never holds order events back.
  localparam integer RECORD_W = MST_ORDER_ID_W + MST_SESSION_W + MST_TMPL_W + MST_STATUS_W +
      3 * TIME_W;

  reg [RECORD_W-1:0] record_reg[0:RECORDS-1];
  reg [RECORD_PTR_W-1:0] record_head_reg;
  reg [RECORD_PTR_W-1:0] record_tail_reg;
  reg [RECORD_PTR_W:0] record_count_reg;
  reg [31:0] record_drops_reg;
  reg rec_valid_reg;
  reg [RECORD_W-1:0] rec_out_reg;

  wire [RECORD_W-1:0] event_record_value = {
    ord_order_id_reg,
    ord_session_reg,
    ord_template_reg,
    ord_status_reg,
    event_arm_ts,
    event_first_ts,
    event_last_ts
  };
  wire [RECORD_W-1:0] frame_record_value = {
    ctx_order_id_reg[head_ctx],
    ctx_session_reg[head_ctx],
    ctx_template_reg[head_ctx],
    ctx_status_reg[head_ctx],
    ctx_arm_ts_reg[head_ctx],
    ctx_first_ts_reg[head_ctx],
    cycle_prev_reg
  };

  wire record_pop = (record_count_reg != {(RECORD_PTR_W + 1) {1'b0}}) &&
      (!rec_valid_reg || ins_rec_ready);
  wire [RECORD_PTR_W:0] record_room = RECORDS[RECORD_PTR_W:0] - record_count_reg +
      {{RECORD_PTR_W{1'b0}}, record_pop};
  wire keep_event = event_record & (record_room != {(RECORD_PTR_W + 1) {1'b0}});
  wire keep_frame = frame_record & (record_room > {{RECORD_PTR_W{1'b0}}, keep_event});
  wire [RECORD_PTR_W-1:0] frame_slot = record_tail_reg + {{(RECORD_PTR_W - 1) {1'b0}}, keep_event};

  always @(posedge clk) begin
    if (rst) begin
      record_head_reg  <= {RECORD_PTR_W{1'b0}};
      record_tail_reg  <= {RECORD_PTR_W{1'b0}};
      record_count_reg <= {(RECORD_PTR_W + 1) {1'b0}};
      record_drops_reg <= 32'd0;
      rec_valid_reg    <= 1'b0;
    end else begin
      if (keep_event) record_reg[record_tail_reg] <= event_record_value;
      if (keep_frame) record_reg[frame_slot] <= frame_record_value;
      record_tail_reg <= record_tail_reg + {{(RECORD_PTR_W - 1) {1'b0}}, keep_event} +
          {{(RECORD_PTR_W - 1) {1'b0}}, keep_frame};
      record_count_reg <= record_count_reg + {{RECORD_PTR_W{1'b0}}, keep_event} +
          {{RECORD_PTR_W{1'b0}}, keep_frame} - {{RECORD_PTR_W{1'b0}}, record_pop};
      if ((event_record && !keep_event) || (frame_record && !keep_frame))
        record_drops_reg <= record_drops_reg + 32'd1;

      rec_valid_reg <= record_pop || (rec_valid_reg && !ins_rec_ready);
      if (record_pop) record_head_reg <= record_head_reg + {{(RECORD_PTR_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (record_pop) rec_out_reg <= record_reg[record_head_reg];
  end

  assign ins_rec_valid = rec_valid_reg;

  assign {ins_rec_order_id, ins_rec_session, ins_rec_template, ins_rec_status, ins_rec_arm_ts,
          ins_rec_first_ts, ins_rec_last_ts} = rec_out_reg;

  // LATENCIES
  // Arm-to-word latencies saturate at 32 bits in the trace entry.
  wire [TIME_W-1:0] first_latency = cycle_count - ctx_arm_ts_reg[first_ctx];
  wire [TIME_W-1:0] last_latency = cycle_prev_reg - ctx_arm_ts_reg[head_ctx];
  wire [31:0] first_latency_sat = (|first_latency[TIME_W-1:32]) ? 32'hffff_ffff :
      first_latency[31:0];
  wire [31:0] last_latency_sat = (|last_latency[TIME_W-1:32]) ? 32'hffff_ffff : last_latency[31:0];

  // TRACE SOURCES
  // Order events go straight to the buffer. The other three wait in one register each for a
  // cycle without an order event, and one arriving at a full register is dropped and counted.
  localparam integer TRACE_W = TIME_W + 4 + MST_TAG_W + MST_SESSION_W + MST_ORDER_ID_W +
      MST_STATUS_W + 32;
  localparam integer STATUS_LSB = 32;
  localparam integer ORDER_ID_LSB = STATUS_LSB + MST_STATUS_W;
  localparam integer SESSION_LSB = ORDER_ID_LSB + MST_ORDER_ID_W;
  localparam integer TAG_LSB = SESSION_LSB + MST_SESSION_W;
  localparam integer TYPE_LSB = TAG_LSB + MST_TAG_W;
  localparam integer TIME_LSB = TYPE_LSB + 4;

  reg hold_first_valid_reg;
  reg hold_last_valid_reg;
  reg hold_retx_valid_reg;
  reg [TRACE_W-1:0] hold_first_reg;
  reg [TRACE_W-1:0] hold_last_reg;
  reg [TRACE_W-1:0] hold_retx_reg;
  reg trace_valid_reg;
  reg [TRACE_W-1:0] trace_reg;
  reg trace_dropped_reg;

  wire take_first = ~ord_valid_reg & hold_first_valid_reg;
  wire take_last = ~ord_valid_reg & ~hold_first_valid_reg & hold_last_valid_reg;
  wire take_retx = ~ord_valid_reg & ~hold_first_valid_reg & ~hold_last_valid_reg &
      hold_retx_valid_reg;
  wire last_order = end_now;
  wire drop_first = first_order & hold_first_valid_reg & ~take_first;
  wire drop_last = last_order & hold_last_valid_reg & ~take_last;
  wire drop_retx = retx_valid_reg & hold_retx_valid_reg & ~take_retx;

  always @(posedge clk) begin
    if (rst) begin
      hold_first_valid_reg <= 1'b0;
      hold_last_valid_reg  <= 1'b0;
      hold_retx_valid_reg  <= 1'b0;
      trace_valid_reg      <= 1'b0;
      trace_dropped_reg    <= 1'b0;
    end else begin
      trace_valid_reg   <= ord_valid_reg | hold_first_valid_reg | hold_last_valid_reg |
          hold_retx_valid_reg;
      trace_dropped_reg <= drop_first | drop_last | drop_retx;

      if (first_order) hold_first_valid_reg <= 1'b1;
      else if (take_first) hold_first_valid_reg <= 1'b0;
      if (last_order) hold_last_valid_reg <= 1'b1;
      else if (take_last) hold_last_valid_reg <= 1'b0;
      if (retx_valid_reg) hold_retx_valid_reg <= 1'b1;
      else if (take_retx) hold_retx_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (first_order && !drop_first) begin
      hold_first_reg <= {
        cycle_count,
        TYPE_FIRST_WORD,
        first_tag_reg,
        ctx_session_reg[first_ctx],
        ctx_order_id_reg[first_ctx],
        {MST_STATUS_W{1'b0}},
        first_latency_sat
      };
    end
    if (last_order && !drop_last) begin
      hold_last_reg <= {
        cycle_prev_reg,
        TYPE_LAST_WORD,
        head_ctx[CTX_INDEX_W-1-:MST_TAG_W],
        ctx_session_reg[head_ctx],
        ctx_order_id_reg[head_ctx],
        {(MST_STATUS_W - 1) {1'b0}},
        eof_good_reg,
        last_latency_sat
      };
    end
    if (retx_valid_reg && !drop_retx) begin
      hold_retx_reg <= {
        cycle_prev_reg,
        TYPE_RETX,
        {MST_TAG_W{1'b0}},
        retx_session_reg,
        {MST_ORDER_ID_W{1'b0}},
        {MST_STATUS_W{1'b0}},
        32'd0
      };
    end

    if (ord_valid_reg) begin
      trace_reg <= {
        cycle_prev_reg,
        1'b0,
        ord_kind_reg,
        ord_tag_reg,
        ord_session_reg,
        ord_order_id_reg,
        ord_status_reg,
        32'd0
      };
    end else if (take_first) trace_reg <= hold_first_reg;
    else if (take_last) trace_reg <= hold_last_reg;
    else if (take_retx) trace_reg <= hold_retx_reg;
  end

  mst_instr_trace u_trace (
      .clk            (clk),
      .rst            (rst),
      .evt_valid      (trace_valid_reg),
      .evt_time       (trace_reg[TIME_LSB+:TIME_W]),
      .evt_type       (trace_reg[TYPE_LSB+:4]),
      .evt_tag        (trace_reg[TAG_LSB+:MST_TAG_W]),
      .evt_session    (trace_reg[SESSION_LSB+:MST_SESSION_W]),
      .evt_order_id   (trace_reg[ORDER_ID_LSB+:MST_ORDER_ID_W]),
      .evt_status     (trace_reg[STATUS_LSB+:MST_STATUS_W]),
      .evt_data       (trace_reg[STATUS_LSB-1:0]),
      .evt_dropped    (trace_dropped_reg),
      .reg_req        (reg_req),
      .reg_we         (reg_we),
      .reg_addr       (reg_addr),
      .reg_wdata      (reg_wdata),
      .reg_wstrb      (reg_wstrb),
      .reg_sel_trace  (reg_sel_trace),
      .trace_reg_ack  (trace_reg_ack),
      .trace_reg_rdata(trace_reg_rdata),
      .trace_reg_err  (trace_reg_err)
  );

  // COUNTERS
  // Arms, commits, aborts and late-field misses are kinds 0 to 3 and fields 0 to 3 of the order
  // row. A throttled ARM is a rejected event with its own status and takes field 4.
  wire count_kind = ~ord_kind_reg[2];
  wire count_throttled = (ord_kind_reg == KIND_REJECT) & (ord_status_reg == MST_ST_REJ_THROTTLED);
  wire [2:0] order_field = count_throttled ? 3'd4 : {1'b0, ord_kind_reg[1:0]};

  mst_instr_counters #(
      .SESSIONS(MST_SESSIONS)
  ) u_counters (
      .clk              (clk),
      .rst              (rst),
      .order_valid      (ord_valid_reg & (count_kind | count_throttled)),
      .order_session    (ord_session_reg),
      .order_counter    (order_field),
      .order_hold       (ins_evt_hold),
      .retx_valid       (retx_valid_reg),
      .retx_session     (retx_session_reg),
      .cycle            (cycle_count),
      .record_drops     (record_drops_reg),
      .context_drops    (ctx_overflow_reg),
      .reg_req          (reg_req),
      .reg_we           (reg_we),
      .reg_addr         (reg_addr),
      .reg_wdata        (reg_wdata),
      .reg_sel_counter  (reg_sel_counter),
      .counter_reg_ack  (counter_reg_ack),
      .counter_reg_rdata(counter_reg_rdata),
      .counter_reg_err  (counter_reg_err)
  );

endmodule
