// Unit test of the instrumentation unit: records, counters, trace buffer and registers.
`timescale 1ns / 1ps

module tb_mst_instr;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int TAGS = 4;
  localparam int SESSIONS = 64;
  localparam int DEPTH = 4096;
  localparam int PT_TO_EOF = 3;  // last word at the patch point to the terminate pulse

  localparam logic [19:0] COUNTER_BASE = 20'h60000;
  localparam logic [19:0] TRACE_BASE = 20'h70000;

  // ORDER EVENT KINDS AND STATUS CODES
  localparam logic [2:0] KIND_ARM = 3'd0;
  localparam logic [2:0] KIND_COMMIT = 3'd1;
  localparam logic [2:0] KIND_ABORT = 3'd2;
  localparam logic [2:0] KIND_LATE_MISS = 3'd3;
  localparam logic [2:0] KIND_SENT = 3'd4;
  localparam logic [2:0] KIND_REJECT = 3'd5;
  localparam int ST_SESS_RESET = 4;
  localparam int ST_PROTOCOL = 13;
  localparam int ST_REJ_THROTTLED = 14;
  localparam int COUNTERS = 6;  // arms, commits, aborts, late misses, retransmits, throttled
  localparam int COUNTER_RETX = 4;
  localparam int COUNTER_THROTTLED = 5;
  localparam int ANSWER_BOUND = 4;  // edges from the sampled request to the answer, any traffic
  localparam logic [3:0] TYPE_FIRST = 4'd6;
  localparam logic [3:0] TYPE_LAST = 4'd7;
  localparam logic [3:0] TYPE_RETX = 4'd8;
  localparam logic [2:0] TXE_RETX = 3'd2;
  localparam logic [3:0] ANY_TYPE = 4'hf;

  // TRACE REGISTERS
  localparam logic [15:0] TR_CTRL = 16'h00;
  localparam logic [15:0] TR_STATUS = 16'h04;
  localparam logic [15:0] TR_PRE = 16'h08;
  localparam logic [15:0] TR_WRITE_INDEX = 16'h0c;
  localparam logic [15:0] TR_FILL = 16'h10;
  localparam logic [15:0] TR_TRIG_INDEX = 16'h14;
  localparam logic [15:0] TR_DROPS = 16'h18;
  localparam logic [15:0] TR_ENABLE = 16'h20;
  localparam logic [15:0] TR_MASK = 16'h24;
  localparam logic [15:0] TR_SESSION = 16'h28;
  localparam logic [15:0] TR_FIRST = 16'h2c;
  localparam logic [15:0] TR_LAST = 16'h30;
  localparam logic [15:0] TR_SEQ = 16'h34;
  localparam logic [15:0] TR_WINDOW = 16'h38;
  localparam logic [15:0] TR_READ_INDEX = 16'h40;
  localparam logic [15:0] TR_DATA0 = 16'h44;

  logic        clk = 1'b0;
  logic        rst;
  logic [63:0] cycle_count;
  logic        ord_evt_valid;
  logic [ 2:0] ord_evt_kind;
  logic [ 1:0] ord_evt_tag;
  logic [ 5:0] ord_evt_session;
  logic [15:0] ord_evt_order_id;
  logic [ 3:0] ord_evt_status;
  logic [ 2:0] ord_evt_template;
  logic [23:0] ord_evt_arm_time;
  logic        ins_rec_ready = 1'b1;
  logic        ord_open_req;
  logic        rtb_rsv_ok;
  logic [ 1:0] ord_open_tag;
  logic [ 5:0] ord_open_session;
  logic [15:0] ord_open_order_id;
  logic        pt_valid;
  logic        pt_first;
  logic        pt_copy;
  logic [ 1:0] pt_tag;
  logic        mtx_eof_stb;
  logic        mtx_eof_good;
  logic        bld_txe_valid;
  logic [ 2:0] bld_txe_kind;
  logic [ 5:0] bld_txe_session;
  logic        reg_req;
  logic        reg_we;
  logic [19:0] reg_addr;
  logic [31:0] reg_wdata;
  logic [ 3:0] reg_wstrb;
  logic        reg_sel_counter;
  logic        reg_sel_trace;
  wire         counter_reg_ack;
  wire  [31:0] counter_reg_rdata;
  wire         counter_reg_err;
  wire         trace_reg_ack;
  wire  [31:0] trace_reg_rdata;
  wire         trace_reg_err;
  wire         ins_rec_valid;
  wire  [15:0] ins_rec_order_id;
  wire  [ 5:0] ins_rec_session;
  wire  [ 2:0] ins_rec_template;
  wire  [ 3:0] ins_rec_status;
  wire  [63:0] ins_rec_arm_ts;
  wire  [63:0] ins_rec_first_ts;
  wire  [63:0] ins_rec_last_ts;
  wire         ins_evt_hold;

  always #1.28 clk = ~clk;

  mst_instr u_dut (.*);

  // BOOKKEEPING
  int checks = 0;
  int errors = 0;
  longint cycle = 0;  // edges since the test began
  longint now = 0;  // the unit's cycle counter after the latest edge

  // The register file owns the cycle counter at the top level. Here it leaves reset 4,096 below
  // 2^24, so the arm times that rejected ARMs carry in 24 bits cross that boundary.
  localparam longint COUNT_BASE = 64'h0000_0000_00ff_f000;
  always @(posedge clk) cycle_count <= rst ? COUNT_BASE : cycle_count + 64'd1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= rst ? COUNT_BASE : now + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%s", what);
    end
  endtask

  // REFERENCE OF ORDERS AND RECORDS
  typedef struct {
    int     session;
    int     template_id;
    int     tag;
    longint arm_ts;
    longint first_ts;
    longint last_ts;
    int     status;
    bit     started;
    bit     ended;
    bit     final_seen;
    bit     decided;
    bit     recorded;
  } order_t;

  typedef struct {
    int     session;
    int     template_id;
    int     status;
    longint arm_ts;
    longint first_ts;
    longint last_ts;
  } record_t;

  order_t orders[int];
  record_t expected_records[int];
  int records_seen = 0;
  int next_id = 1;

  task automatic close_if_done(input int id);
    if (orders[id].final_seen && (!orders[id].started || orders[id].ended) &&
        !orders[id].recorded) begin
      record_t r;
      r.session = orders[id].session;
      r.template_id = orders[id].template_id;
      r.status = orders[id].status;
      r.arm_ts = orders[id].arm_ts;
      r.first_ts = orders[id].started ? orders[id].first_ts : 0;
      r.last_ts = orders[id].started ? orders[id].last_ts : 0;
      expected_records[id] = r;
      orders[id].recorded = 1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst && ins_rec_valid && ins_rec_ready) begin
      int id;
      id = ins_rec_order_id;
      records_seen++;
      if (!expected_records.exists(id)) begin
        check(0, $sformatf("record for order %0d not expected", id));
      end else begin
        record_t r;
        r = expected_records[id];
        check(
            ins_rec_session == r.session && ins_rec_template == r.template_id &&
              ins_rec_status == r.status && ins_rec_arm_ts == r.arm_ts &&
              ins_rec_first_ts == r.first_ts && ins_rec_last_ts == r.last_ts,
            $sformatf(
            "order %0d record: session %0d/%0d template %0d/%0d status %0d/%0d arm %0d/%0d first %0d/%0d last %0d/%0d",
            id,
            ins_rec_session,
            r.session,
            ins_rec_template,
            r.template_id,
            ins_rec_status,
            r.status,
            ins_rec_arm_ts,
            r.arm_ts,
            ins_rec_first_ts,
            r.first_ts,
            ins_rec_last_ts,
            r.last_ts
            ));
        expected_records.delete(id);
      end
    end
  end

  // REFERENCE OF COUNTERS AND TRACE EVENTS
  longint counts[SESSIONS][COUNTERS];
  bit [127:0] trace_events[bit [127:0]];
  longint count_times[$];  // increments of the watched counter
  int watch_session = 7;
  bit reader_on = 0;
  int live_reads;
  longint last_read[SESSIONS];
  longint counts_before_burst;

  function automatic bit [127:0] trace_entry(input longint ts, input logic [3:0] kind,
                                             input int tag, input int session, input int id,
                                             input int status, input longint data);
    return {ts[63:0], kind, tag[1:0], session[5:0], id[15:0], status[3:0], data[31:0]};
  endfunction

  // ORDER EVENT DRIVER
  // One event per cycle at most. The reference takes the time of the cycle the pulse is driven.
  typedef struct {
    logic [2:0] kind;
    int tag;
    int session;
    int id;
    int status;
    int template_id;
    longint arm_time;  // edge of the ARM, which a rejected ARM's record carries
  } event_t;

  event_t event_queue[$];

  typedef struct {
    longint at;
    int session;
    int counter;
  } counted_t;
  bit flood_on = 0;
  counted_t flood_log[$];  // counted events of the flood with their times
  int stall_left = 0;
  bit events_on = 1;
  event_t held_event;  // presented under the hold, taken on the next cycle
  bit held_on = 0;

  // Drives the event on the port without taking it
  task automatic present(input event_t e);
    ord_evt_valid = 1'b1;
    ord_evt_kind = e.kind;
    ord_evt_tag = e.tag;
    ord_evt_session = e.session;
    ord_evt_order_id = e.id;
    ord_evt_status = e.status;
    ord_evt_template = e.template_id;
    ord_evt_arm_time = e.arm_time[23:0];
  endtask

  // Presents the event in a cycle without the hold, so the unit takes it
  task automatic emit(input event_t e);
    present(e);
    trace_events[trace_entry(now, {1'b0, e.kind}, e.tag, e.session, e.id, e.status, 0)] = 1;
    if (e.kind <= KIND_LATE_MISS) begin
      counts[e.session][e.kind]++;
      if (e.session == watch_session && e.kind == KIND_COMMIT) count_times.push_back(now);
    end
    if (e.kind == KIND_REJECT && e.status == ST_REJ_THROTTLED) counts[e.session][COUNTER_THROTTLED]++;
    if (flood_on) flood_log.push_back('{now, e.session, counter_of(e)});
    case (e.kind)
      KIND_ABORT, KIND_LATE_MISS, KIND_SENT: begin
        if (orders.exists(e.id)) begin
          orders[e.id].final_seen = 1;
          orders[e.id].status = e.status;
          close_if_done(e.id);
        end
      end
      // A PROTOCOL beat carries the last id of its tag and gets no record.
      KIND_REJECT: if (e.status != ST_PROTOCOL) begin
        record_t r;
        r.session = e.session;
        r.template_id = e.template_id;
        r.status = e.status;
        r.arm_ts = e.arm_time;
        r.first_ts = 0;
        r.last_ts = 0;
        expected_records[e.id] = r;
      end
      default:  ;
    endcase
  endtask


  // The counter an event counts in, -1 for none
  function automatic int counter_of(input event_t e);
    if (e.kind <= KIND_LATE_MISS) return e.kind;
    if (e.kind == KIND_REJECT && e.status == ST_REJ_THROTTLED) return COUNTER_THROTTLED;
    return -1;
  endfunction

  // FLOOD OF COUNTED EVENTS
  // Order control presents an event on every cycle that the hold leaves free. The kinds are
  // commits, aborts and misses with no open order, and throttled ARMs.
  function automatic event_t flood_event();
    event_t e;
    e.tag = $urandom_range(0, 3);
    e.session = $urandom_range(0, 3);
    e.id = 0;
    e.status = 0;
    e.template_id = $urandom_range(0, 7);
    e.arm_time = now;
    case ($urandom_range(0, 3))
      0: e.kind = KIND_COMMIT;
      1: e.kind = KIND_ABORT;
      2: e.kind = KIND_LATE_MISS;
      default: begin
        e.kind = KIND_REJECT;
        e.status = ST_REJ_THROTTLED;
        e.id = next_id++;
      end
    endcase
    return e;
  endfunction

  always @(negedge clk) begin
    ord_evt_valid    = 1'b0;
    ord_evt_kind     = $urandom();
    ord_evt_tag      = $urandom();
    ord_evt_session  = $urandom();
    ord_evt_order_id = $urandom();
    ord_evt_status   = $urandom();
    ord_evt_template = $urandom();
    ord_evt_arm_time = 24'hffffff;
    // Now and then the queue stalls, as order control's own event queue does behind a burst.
    if (stall_left > 0) stall_left--;
    else if ($urandom_range(0, 199) == 0) stall_left = $urandom_range(4, 24);
    // Order control keeps its head on the port under the hold, and the unit takes it on the
    // next cycle, which the hold always leaves free.
    if (rst) begin
      held_on = 0;
    end else if (held_on) begin
      held_on = 0;
      emit(held_event);
    end else if (flood_on || (events_on && stall_left == 0 && event_queue.size() > 0 &&
                              $urandom_range(0, 9) < 6)) begin
      event_t e;
      e = flood_on ? flood_event() : event_queue.pop_front();
      if (ins_evt_hold) begin
        present(e);
        held_event = e;
        held_on = 1;
      end else begin
        emit(e);
      end
    end
  end

  // New order on a tag, of a random session and template
  function automatic int new_order(input int tag);
    int id;
    id = next_id++;
    orders[id] = '{
        session: $urandom_range(0, SESSIONS - 1),
        template_id: $urandom_range(0, 7),
        tag: tag,
        default: 0
    };
    return id;
  endfunction

  task automatic push_event(input logic [2:0] kind, input int tag, input int id, input int status);
    event_t e;
    e.kind = kind;
    e.tag = tag;
    e.id = id;
    e.status = status;
    e.session = orders.exists(id) ? orders[id].session : $urandom_range(0, SESSIONS - 1);
    e.template_id = orders.exists(id) ? orders[id].template_id : $urandom_range(0, 7);
    e.arm_time = now;
    event_queue.push_back(e);
  endtask

  // An ARM that a session reset ends at its check opens no context, and its abort is its only
  // event. Its record carries the edge of the ARM, as a rejected ARM's does.
  task automatic end_at_check(input int tag);
    int id;
    id = new_order(tag);
    orders[id].arm_ts  = now;
    orders[id].decided = 1;
    push_event(KIND_ABORT, tag, id, ST_SESS_RESET);
  endtask

  // LINK AND TERMINATE PULSES
  semaphore link = new(1);
  typedef struct {
    longint due;
    int id;  // 0 for a frame that is not an order
    bit good;
  } eof_t;
  eof_t eof_queue[$];

  always @(negedge clk) begin
    mtx_eof_stb  = 1'b0;
    mtx_eof_good = $urandom();
    if (!rst && eof_queue.size() > 0 && eof_queue[0].due <= cycle) begin
      eof_t f;
      f = eof_queue.pop_front();
      mtx_eof_stb = 1'b1;
      mtx_eof_good = f.good;
      if (f.id != 0 && orders.exists(f.id)) begin
        orders[f.id].last_ts = now;
        orders[f.id].ended = 1;
        trace_events[trace_entry(
          now,
          TYPE_LAST,
          orders[f.id].tag,
          orders[f.id].session,
          f.id,
          f.good,
          now-orders[f.id].arm_ts
        )] = 1;
        close_if_done(f.id);
      end
    end
  end

  // Opens an order as order control does on its arm decision, ahead of the queued ARM event.
  semaphore open_bus = new(1);

  // Between opens the request and the buffer's answer are never high together, but either can
  // be, as for an ARM refused for want of blocks.
  task automatic idle_open();
    case ($urandom_range(0, 2))
      0: begin
        ord_open_req = 1'b0;
        rtb_rsv_ok   = 1'b0;
      end
      1: begin
        ord_open_req = 1'b1;
        rtb_rsv_ok   = 1'b0;
      end
      default: begin
        ord_open_req = 1'b0;
        rtb_rsv_ok   = 1'b1;
      end
    endcase
  endtask

  task automatic open_order(input int tag, input int id);
    open_bus.get(1);
    @(negedge clk);
    ord_open_req     = 1'b1;
    rtb_rsv_ok       = 1'b1;
    ord_open_tag     = tag;
    ord_open_session = orders[id].session;
    ord_open_order_id = id;
    orders[id].arm_ts = now;
    @(negedge clk);
    idle_open();
    ord_open_tag     = $urandom();
    ord_open_session = $urandom();
    ord_open_order_id = $urandom();
    open_bus.put(1);
  endtask

  // Sends one frame at the patch point. Returns with the link released after the last word.
  task automatic send_frame(input int id, input int tag, input int words, input int abort_word);
    link.get(1);
    for (int w = 0; w < words; w++) begin
      @(negedge clk);
      pt_valid = 1'b1;
      pt_first = (w == 0);
      pt_copy  = (id != 0);
      pt_tag   = tag;
      if (w == 0 && id != 0) begin
        orders[id].started = 1;
        orders[id].first_ts = now + 1;
        trace_events[trace_entry(now+1, TYPE_FIRST, tag, orders[id].session, id, 0,
                                 now+1-orders[id].arm_ts)] = 1;
      end
      if (w == abort_word) begin
        orders[id].decided = 1;
        push_event(KIND_ABORT, tag, id, 1);
        break;
      end
    end
    eof_queue.push_back('{due: cycle + PT_TO_EOF, id: id, good: (abort_word < 0)});
    @(negedge clk);
    pt_valid = 1'b0;
    pt_first = 1'b0;
    pt_copy  = $urandom();
    pt_tag   = $urandom();
    link.put(1);
  endtask

  // TAG PROCESS
  // Each tag runs orders one after another, and a new ARM follows its final event at once.
  int first_delay_max = 12;

  // A tag holds at most two orders whose records are open, as the unit keeps two per tag.
  task automatic run_tag(input int tag, input int order_count);
    int history[$];
    for (int n = 0; n < order_count; n++) begin
      int id;
      int path;
      if (history.size() >= 2) begin
        int older;
        older = history.pop_front();
        wait (!orders.exists(older) || orders[older].recorded);
      end
      id = new_order(tag);
      history.push_back(id);
      if ($urandom_range(0, 3) == 0) orders[id].session = watch_session;
      open_order(tag, id);
      push_event(KIND_ARM, tag, id, 0);
      path = $urandom_range(0, 9);
      repeat ($urandom_range(2, first_delay_max)) @(negedge clk);
      if (path < 2) begin
        orders[id].decided = 1;
        push_event((path == 0) ? KIND_ABORT : KIND_LATE_MISS, tag, id, (path == 0) ? 1 : 2);
      end else begin
        int words;
        int abort_word;
        if ($urandom_range(0, 1)) push_event(KIND_COMMIT, tag, id, 0);
        words = $urandom_range(8, 14);
        abort_word = ($urandom_range(0, 9) == 0) ? $urandom_range(0, words - 1) : -1;
        send_frame(id, tag, words, abort_word);
        if (abort_word < 0) begin
          if ($urandom_range(0, 1)) begin
            wait (!orders.exists(id) || orders[id].ended);
            repeat ($urandom_range(0, 3)) @(negedge clk);
          end
          orders[id].decided = 1;
          push_event(KIND_SENT, tag, id, 0);
        end
      end
      wait (!orders.exists(id) || orders[id].decided);
      if ($urandom_range(0, 4) == 0) begin
        int rejected;
        rejected = next_id++;
        push_event(KIND_REJECT, tag, rejected, $urandom_range(0, 1) ? 8 : ST_REJ_THROTTLED);
      end
      if (id % 5 == 0) push_event(KIND_REJECT, tag, id, ST_PROTOCOL);
      if ($urandom_range(0, 7) == 0) end_at_check(tag);
    end
  endtask

  // ARMS ENDED AT THEIR CHECK
  // With follow set, the next ARM on the tag opens its context while the abort of the ended ARM
  // still waits in the queue.
  task automatic reset_at_check(input int tag, input bit follow);
    int later;
    events_on = 1;
    wait (event_queue.size() == 0);
    events_on = 0;
    end_at_check(tag);
    if (follow) begin
      later = new_order(tag);
      repeat (2) @(negedge clk);
      open_order(tag, later);
      push_event(KIND_ARM, tag, later, 0);
      push_event(KIND_COMMIT, tag, later, 0);
      events_on = 1;
      send_frame(later, tag, 10, -1);
      orders[later].decided = 1;
      push_event(KIND_SENT, tag, later, 0);
    end
    events_on = 1;
    wait (event_queue.size() == 0 && eof_queue.size() == 0);
    repeat (20) @(negedge clk);
  endtask

  task automatic other_frames(input int count);
    for (int n = 0; n < count; n++) begin
      repeat ($urandom_range(5, 60)) @(negedge clk);
      send_frame(0, $urandom_range(0, 3), $urandom_range(8, 20), -1);
    end
  endtask

  // The builder reports one transmit event per frame, and a frame takes at least 8 words, so
  // events are driven at least 8 cycles apart.
  bit retx_on = 0;
  int txe_gap = 0;
  always @(negedge clk) begin
    bld_txe_valid   = 1'b0;
    bld_txe_kind    = $urandom();
    bld_txe_session = reader_on ? $urandom_range(0, 3) : $urandom();
    txe_gap++;
    if (!rst && retx_on && txe_gap >= 8 && $urandom_range(0, reader_on ? 1 : 4) == 0) begin
      txe_gap = 0;
      bld_txe_valid = 1'b1;
      bld_txe_kind  = $urandom_range(0, 1) ? TXE_RETX : 3'($urandom_range(0, 4));
      if (bld_txe_kind == TXE_RETX) begin
        counts[bld_txe_session][4]++;
        trace_events[trace_entry(now, TYPE_RETX, 0, bld_txe_session, 0, 0, 0)] = 1;
      end
    end
  end

  // REGISTER BUS MASTER
  int last_wait;  // edges from the sampled request to the edge that raised the answer
  task automatic reg_access(input bit trace, input bit write, input logic [15:0] offset,
                            input logic [31:0] wdata, input logic [3:0] strobe,
                            output logic [31:0] rdata, output bit err);
    int wait_cycles;
    @(negedge clk);
    reg_req         = 1'b1;
    reg_we          = write;
    reg_addr        = (trace ? TRACE_BASE : COUNTER_BASE) | {4'd0, offset};
    reg_wdata       = wdata;
    reg_wstrb       = strobe;
    reg_sel_counter = !trace;
    reg_sel_trace   = trace;
    @(negedge clk);
    reg_req         = 1'b0;
    reg_sel_counter = 1'b0;
    reg_sel_trace   = 1'b0;
    reg_addr        = $urandom();
    wait_cycles     = 0;
    while (!(trace ? trace_reg_ack : counter_reg_ack)) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 10) $fatal(1, "register access to %h not answered", offset);
    end
    rdata = trace ? trace_reg_rdata : counter_reg_rdata;
    err   = trace ? trace_reg_err : counter_reg_err;
    last_wait = wait_cycles;
  endtask

  task automatic reg_write(input bit trace, input logic [15:0] offset, input logic [31:0] value);
    logic [31:0] unused;
    bit err;
    reg_access(trace, 1, offset, value, 4'hf, unused, err);
    check(!err, $sformatf("write to %h refused", offset));
  endtask

  task automatic reg_read(input bit trace, input logic [15:0] offset, output logic [31:0] value);
    bit err;
    reg_access(trace, 0, offset, 0, 4'h0, value, err);
    check(!err, $sformatf("read of %h refused", offset));
  endtask

  task automatic expect_error(input bit trace, input bit write, input logic [15:0] offset);
    logic [31:0] value;
    bit err;
    reg_access(trace, write, offset, 32'h1234_5678, 4'hf, value, err);
    check(err, $sformatf("access to %h (write %0d) not refused", offset, write));
  endtask

  task automatic read_counter(input int session, input int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(0, 16'(session * 64 + index * 8), low);
    reg_read(0, 16'(session * 64 + index * 8 + 4), high);
    value = {high[15:0], low};
  endtask

  // TRAFFIC
  task automatic traffic(input int orders_per_tag, input int other_count);
    events_on = 1;
    retx_on   = 1;
    fork
      run_tag(0, orders_per_tag);
      run_tag(1, orders_per_tag);
      run_tag(2, orders_per_tag);
      run_tag(3, orders_per_tag);
      other_frames(other_count);
    join
    retx_on = 0;
    wait (event_queue.size() == 0 && eof_queue.size() == 0);
    repeat (20) @(negedge clk);
  endtask

  // Reads retransmit counters while their updates run; a value never exceeds the reference
  // at the reply and never falls behind an earlier read.

  task automatic live_reader();
    while (reader_on) begin
      int session;
      longint value;
      session = $urandom_range(0, 3);
      read_counter(session, 4, value);
      check(value <= counts[session][4] && value >= last_read[session], $sformatf(
            "retransmit counter %0d read %0d in traffic, reference %0d, last read %0d",
            session,
            value,
            counts[session][4],
            last_read[session]
            ));
      last_read[session] = value;
      live_reads++;
    end
  endtask

  task automatic check_counters();
    for (int s = 0; s < SESSIONS; s++) begin
      for (int k = 0; k < COUNTERS; k++) begin
        longint value;
        read_counter(s, k, value);
        check(value == counts[s][k], $sformatf(
              "counter session %0d index %0d: %0d, expected %0d", s, k, value, counts[s][k]));
      end
    end
  endtask

  // The record reader stalls now and then, so the last records can still be on their way.
  task automatic check_records_drained();
    for (int waited = 0; expected_records.size() != 0 && waited < 2000; waited++) @(negedge clk);
    check(expected_records.size() == 0, $sformatf(
          "%0d order records missing", expected_records.size()));
    foreach (expected_records[id]) if (errors < 30) $display("missing record for order %0d", id);
  endtask

  // Back-to-back commits and stray misses on few sessions, with a counter read among them. The
  // misses find no open order and must leave no record.
  task automatic counter_burst();
    longint value;
    longint request_time;
    longint low_bound;
    longint high_bound;
    fork
      begin
        for (int n = 0; n < 400; n++) begin
          event_t e;
          e.kind = ($urandom_range(0, 3) == 0) ? KIND_LATE_MISS : KIND_COMMIT;
          e.tag = $urandom_range(0, 3);
          e.session = $urandom_range(0, 1) ? watch_session : $urandom_range(6, 8);
          e.id = 0;
          e.status = 0;
          e.template_id = 0;
          event_queue.push_back(e);
        end
      end
      begin
        repeat (50) @(negedge clk);
        request_time = now;
        read_counter(watch_session, KIND_COMMIT, value);
        low_bound  = 0;
        high_bound = 0;
        foreach (count_times[i]) begin
          if (count_times[i] + 6 <= request_time) low_bound++;
          if (count_times[i] <= now) high_bound++;
        end
        check(value >= low_bound + counts_before_burst && value <= high_bound + counts_before_burst,
              $sformatf(
              "counter read in traffic: %0d outside %0d..%0d",
              value,
              low_bound + counts_before_burst,
              high_bound + counts_before_burst
              ));
      end
    join
    wait (event_queue.size() == 0);
    repeat (10) @(negedge clk);
  endtask

  // EVENT HOLD
  // The hold follows a counter read request by one edge and lasts one cycle. An event that
  // order control presents under it is taken on the next cycle.
  int holds_seen = 0;
  int held_presented = 0;
  bit hold_before = 0;
  bit counter_read_before = 0;

  always @(posedge clk) begin
    if (!rst && ins_evt_hold) begin
      holds_seen++;
      check(!hold_before, "event hold on two cycles in a row");
      check(counter_read_before, "event hold with no counter read requested on the edge before");
      if (ord_evt_valid) held_presented++;
    end
    hold_before = !rst && ins_evt_hold;
    counter_read_before = reg_req && reg_sel_counter && !reg_we;
  end

  // Counter reads while order events come on every cycle that the hold leaves free. Every read
  // is answered within the bound, counts every event presented six edges before its request and
  // none presented after its answer, and never falls behind an earlier read.
  task automatic counter_flood(input int reads);
    longint start_counts[4][COUNTERS];
    longint last_value[4][COUNTERS];
    int holds_before;
    int presented_before;
    int order_reads;
    int waited_reads;
    int max_wait;
    holds_before = holds_seen;
    presented_before = held_presented;
    order_reads  = 0;
    waited_reads = 0;
    max_wait     = 0;
    foreach (start_counts[i, k]) begin
      start_counts[i][k] = counts[i][k];
      last_value[i][k] = counts[i][k];
    end
    flood_log.delete();
    flood_on = 1;
    repeat (20) @(negedge clk);
    for (int n = 0; n < reads; n++) begin
      int session;
      int index;
      longint request_time;
      longint low_bound;
      longint high_bound;
      longint value;
      logic [31:0] low_word;
      logic [31:0] high_word;
      session = $urandom_range(0, 3);
      index = $urandom_range(0, COUNTERS - 1);
      request_time = now;
      reg_read(0, 16'(session * 64 + index * 8), low_word);
      check(last_wait <= ANSWER_BOUND, $sformatf(
            "counter %0d of session %0d answered %0d edges after its request, bound %0d",
            index,
            session,
            last_wait,
            ANSWER_BOUND
            ));
      if (last_wait > max_wait) max_wait = last_wait;
      if (index != COUNTER_RETX) order_reads++;
      if (index != COUNTER_RETX && last_wait == ANSWER_BOUND) waited_reads++;
      low_bound  = start_counts[session][index];
      high_bound = start_counts[session][index];
      foreach (flood_log[i]) begin
        if (flood_log[i].session == session && flood_log[i].counter == index) begin
          if (flood_log[i].at + 6 <= request_time) low_bound++;
          if (flood_log[i].at <= now) high_bound++;
        end
      end
      reg_read(0, 16'(session * 64 + index * 8 + 4), high_word);
      value = {high_word[15:0], low_word};
      check(value >= low_bound && value <= high_bound && value >= last_value[session][index],
            $sformatf(
            "counter %0d of session %0d read %0d in the flood, expected %0d..%0d, last read %0d",
            index,
            session,
            value,
            low_bound,
            high_bound,
            last_value[session][index]
            ));
      last_value[session][index] = value;
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    flood_on = 0;
    repeat (10) @(negedge clk);
    check(flood_log.size() > reads * 5, $sformatf(
          "only %0d counted events in the flood", flood_log.size()));
    check(waited_reads > 0, "no counter read in the flood waited for the port");
    check(holds_seen - holds_before > 0 && holds_seen - holds_before <= order_reads, $sformatf(
          "%0d event holds for %0d order counter reads", holds_seen - holds_before, order_reads));
    check(held_presented - presented_before > 0, "no event hold found an event presented");
    $display("flood: %0d reads, %0d counted events, %0d holds, longest answer %0d edges", reads,
             flood_log.size(), holds_seen - holds_before, max_wait);
  endtask

  // TRACE READ-BACK
  task automatic read_entry(input int index, output bit [127:0] entry);
    logic [31:0] word;
    reg_write(1, TR_READ_INDEX, index);
    for (int w = 0; w < 4; w++) begin
      reg_read(1, 16'(TR_DATA0 + 4 * w), word);
      entry[w*32+:32] = word;
    end
  endtask

  // Waits for the trace to stop, then checks its counts, every entry and the trigger entry.
  // Mode 1: no earlier entry may match the type and session, 2: no earlier first-word latency
  // may pass the limit, 3: an arm must sit within the window before the trigger, 4: no earlier
  // entry may be of the session.
  localparam int MODE_NONE = 0;
  localparam int MODE_MASK = 1;
  localparam int MODE_LATENCY = 2;
  localparam int MODE_SEQUENCE = 3;
  localparam int MODE_SESSION = 4;

  task automatic check_trace(input string name, input int pre, input logic [3:0] trigger_type,
                             input int trigger_session, input int mode, input int limit,
                             output bit [127:0] trigger_entry);
    bit [127:0] entries[$];
    int position;
    logic [31:0] status;
    logic [31:0] write_index;
    logic [31:0] fill;
    logic [31:0] trigger_index;
    int oldest;
    int waited;
    waited = 0;
    do begin
      reg_read(1, TR_STATUS, status);
      waited++;
    end while (status[2:0] != 3'b110 && waited < 20000);
    check(status[2:0] == 3'b110, $sformatf("%s: trace status %b, expected done", name, status[2:0]
          ));
    reg_read(1, TR_WRITE_INDEX, write_index);
    reg_read(1, TR_FILL, fill);
    reg_read(1, TR_TRIG_INDEX, trigger_index);
    check(((write_index - trigger_index) & (DEPTH - 1)) == ((DEPTH - pre) & (DEPTH - 1)), $sformatf(
          "%s: %0d entries after the trigger, expected %0d",
          name,
          (write_index - trigger_index) & (DEPTH - 1),
          DEPTH - pre
          ));
    oldest = (write_index - fill) & (DEPTH - 1);
    for (int i = 0; i < fill; i++) begin
      bit [127:0] entry;
      int index;
      index = (oldest + i) & (DEPTH - 1);
      read_entry(index, entry);
      entries.push_back(entry);
      check(trace_events.exists(entry), $sformatf(
            "%s: entry %0d %h was never an event", name, index, entry));
      if (index == trigger_index) begin
        trigger_entry = entry;
        check(
            (trigger_type == ANY_TYPE || entry[63:60] == trigger_type) && (trigger_session < 0 ||
                                               entry[57:52] == trigger_session),
            $sformatf("%s: trigger entry %h", name, entry));
      end
    end

    // The pre-trigger depth is kept once the buffer has filled.
    position = (trigger_index - oldest) & (DEPTH - 1);
    check(fill == DEPTH ? position == pre : position <= pre, $sformatf(
          "%s: %0d entries before the trigger, pre-trigger depth %0d, fill %0d",
          name,
          position,
          pre,
          fill
          ));
    for (int i = 0; i < position && i < entries.size(); i++) begin
      bit [127:0] e;
      e = entries[i];
      if (mode == MODE_MASK)
        check(!(e[63:60] == trigger_type && e[57:52] == trigger_session), $sformatf(
              "%s: entry %h should have triggered", name, e));
      if (mode == MODE_SESSION)
        check(e[57:52] != trigger_session, $sformatf("%s: entry %h should have triggered", name, e));
      if (mode == MODE_LATENCY)
        check(!(e[63:60] == TYPE_FIRST && e[31:0] > limit), $sformatf(
              "%s: entry %h should have triggered", name, e));
    end
    if (mode == MODE_SEQUENCE) begin
      bit found;
      found = 0;
      for (int i = position - limit; i < position; i++)
      if (i >= 0 && entries[i][63:60] == KIND_ARM) found = 1;
      check(found, $sformatf("%s: no arm in the %0d entries before the trigger", name, limit));
    end
  endtask

  task automatic start_trace(input int pre, input logic [4:0] enable, input logic [15:0] mask,
                             input int session);
    reg_write(1, TR_CTRL, 0);
    reg_write(1, TR_PRE, pre);
    reg_write(1, TR_ENABLE, enable);
    reg_write(1, TR_MASK, mask);
    reg_write(1, TR_SESSION, session);
    reg_write(1, TR_CTRL, 1);
  endtask

  // RESET
  task automatic apply_reset();
    @(negedge clk);
    rst = 1'b1;
    events_on = 0;
    retx_on = 0;
    event_queue.delete();
    eof_queue.delete();
    expected_records.delete();
    orders.delete();
    trace_events.delete();
    count_times.delete();
    foreach (counts[s, k]) counts[s][k] = 0;
    pt_valid = 1'b0;
    pt_first = 1'b0;
    link = new(1);
    open_bus = new(1);
    idle_open();
    repeat (3) @(negedge clk);
    rst = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] value;
    logic [31:0] cycle_low;
    logic [31:0] cycle_high;
    bit [127:0] trigger_entry;
    bit err;

    rst             = 1'b1;
    idle_open();
    ord_open_tag    = 2'd0;
    ord_open_session = 6'd0;
    ord_open_order_id = 16'd0;
    pt_valid        = 1'b0;
    pt_first        = 1'b0;
    pt_copy         = 1'b0;
    pt_tag          = 2'd0;
    reg_req         = 1'b0;
    reg_we          = 1'b0;
    reg_addr        = 20'd0;
    reg_wdata       = 32'd0;
    reg_wstrb       = 4'd0;
    reg_sel_counter = 1'b0;
    reg_sel_trace   = 1'b0;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // An access right after reset, the cycle counter, and refused accesses.
    reg_read(0, 16'h1008, cycle_low);
    check(cycle_low == 32'(COUNT_BASE + 1), $sformatf(
          "cycle counter reads %0d in the first cycle after reset", cycle_low));
    reg_read(0, 16'h100c, cycle_high);
    check(cycle_high == 0, "cycle counter high word");
    expect_error(0, 1, 16'h0000);
    expect_error(0, 0, 16'h0002);
    expect_error(0, 0, 16'h0030);
    expect_error(0, 0, 16'h0038);
    expect_error(0, 0, 16'h2000);
    expect_error(1, 0, 16'h0100);
    expect_error(1, 1, TR_STATUS);
    reg_write(1, TR_WINDOW, 32'h1122_3344);
    reg_access(1, 1, TR_WINDOW, 32'haabb_ccdd, 4'b0101, value, err);
    reg_read(1, TR_WINDOW, value);
    check(value == 32'h11bb_33dd, $sformatf("byte strobes: window reads %h", value));

    // Mask trigger on late-field misses of one session, with a deep pre-trigger.
    start_trace(3000, 5'b10001, 16'h0008, watch_session);
    traffic(150, 60);
    check_records_drained();
    check_counters();
    check_trace("mask", 3000, 4'd3, watch_session, MODE_MASK, 0, trigger_entry);
    reg_read(0, 16'h1010, value);
    check(value == 0, $sformatf("%0d order records dropped", value));

    // Retransmit counter reads that share the update port.
    foreach (last_read[i]) last_read[i] = 0;
    reader_on  = 1;
    live_reads = 0;
    fork
      begin
        traffic(20, 5);
        reader_on = 0;
      end
      live_reader();
    join
    check(live_reads > 100, $sformatf("only %0d retransmit counter reads in traffic", live_reads));
    check_counters();

    // Counter reads in the middle of back-to-back updates.
    counts_before_burst = counts[watch_session][KIND_COMMIT];
    count_times.delete();
    counter_burst();
    check_counters();

    // Counter reads under a continuous stream of counted events.
    counter_flood(300);
    check_records_drained();
    check_counters();

    // First-word latency over a threshold.
    start_trace(4000, 5'b00010, 0, 0);
    reg_write(1, TR_FIRST, 30);
    first_delay_max = 40;
    traffic(40, 10);
    check_trace("latency", 4000, TYPE_FIRST, -1, MODE_LATENCY, 30, trigger_entry);
    check(trigger_entry[31:0] > 30, $sformatf("latency trigger on %0d cycles", trigger_entry[31:0]
          ));
    first_delay_max = 12;
    check_records_drained();

    // Arm followed by a retransmit within a window, then a forced trigger.
    start_trace(3900, 5'b01000, 0, 0);
    reg_write(1, TR_SEQ, {4'(TYPE_RETX), 4'(KIND_ARM)});
    reg_write(1, TR_WINDOW, 3);
    traffic(80, 20);
    check_trace("sequence", 3900, TYPE_RETX, -1, MODE_SEQUENCE, 3, trigger_entry);

    start_trace(4090, 5'b00000, 0, 0);
    reg_write(1, TR_CTRL, 3);
    traffic(40, 10);
    check_trace("force", 4090, ANY_TYPE, -1, MODE_NONE, 0, trigger_entry);

    // Session bit alone is a trigger of its own
    start_trace(3500, 5'b10000, 0, watch_session);
    traffic(40, 10);
    check_trace("session", 3500, ANY_TYPE, watch_session, MODE_SESSION, 0, trigger_entry);

    // Trigger forced on a running capture, which keeps running
    start_trace(4090, 5'b00000, 0, 0);
    reg_write(1, TR_CTRL, 2);
    traffic(40, 10);
    check_trace("force running", 4090, ANY_TYPE, -1, MODE_NONE, 0, trigger_entry);
    check_records_drained();
    check_counters();

    // Reset in the middle of traffic, then an access in the first cycle after it.
    fork
      traffic(30, 5);
      begin
        repeat (300) @(negedge clk);
        apply_reset();
      end
    join_any
    disable fork;
    apply_reset();
    reg_read(0, 16'h0000 + watch_session * 64 + 8, value);
    check(value == 0, "counter not cleared by reset");
    traffic(30, 10);
    check_records_drained();
    check_counters();

    // Counter clear from its control register.
    reg_write(0, 16'h1000, 1);
    foreach (counts[s, k]) counts[s][k] = 0;
    check_counters();

    // ARMs that a session reset ends at their check, alone and with a later ARM on the tag
    for (int tag = 0; tag < TAGS; tag++) begin
      reset_at_check(tag, 1'b0);
      reset_at_check(tag, 1'b1);
    end
    check_records_drained();
    check_counters();

    // A rejected ARM whose event waits across 2^24 carries an arm time from below it.
    apply_reset();
    wait (now >= 64'h0100_0000 - 4);
    push_event(KIND_REJECT, 0, next_id++, 8);
    event_queue[$].arm_time = now - 20;
    wait (now >= 64'h0100_0000 + 8);
    events_on = 1;
    wait (event_queue.size() == 0);
    check_records_drained();

    if (errors != 0) $fatal(1, "FAIL tb_mst_instr: %0d errors in %0d checks", errors, checks);
    $display("PASS tb_mst_instr: %0d checks, %0d order records", checks, records_seen);
    $finish;
  end

endmodule
