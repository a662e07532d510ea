// INSTRUMENTATION REGISTERS
localparam [19:0] INS_COUNTERS       = 20'h60000;
localparam [19:0] INS_COUNTER_CLEAR  = INS_COUNTERS + 20'h1000;
localparam [19:0] INS_CYCLE_LO       = INS_COUNTERS + 20'h1008;
localparam [19:0] INS_CYCLE_HI       = INS_COUNTERS + 20'h100c;
localparam [19:0] INS_RECORD_DROPS   = INS_COUNTERS + 20'h1010;
localparam [19:0] INS_CONTEXT_LOSSES = INS_COUNTERS + 20'h1014;
localparam [19:0] TRC_CTRL           = 20'h70000;
localparam [19:0] TRC_STATUS         = TRC_CTRL + 20'h04;
localparam [19:0] TRC_PRE            = TRC_CTRL + 20'h08;
localparam [19:0] TRC_WRITE_INDEX    = TRC_CTRL + 20'h0c;
localparam [19:0] TRC_FILL           = TRC_CTRL + 20'h10;
localparam [19:0] TRC_TRIG_INDEX     = TRC_CTRL + 20'h14;
localparam [19:0] TRC_DROPS          = TRC_CTRL + 20'h18;
localparam [19:0] TRC_ENABLE         = TRC_CTRL + 20'h20;
localparam [19:0] TRC_MASK           = TRC_CTRL + 20'h24;
localparam [19:0] TRC_SESSION        = TRC_CTRL + 20'h28;
localparam [19:0] TRC_FIRST_LIMIT    = TRC_CTRL + 20'h2c;
localparam [19:0] TRC_LAST_LIMIT     = TRC_CTRL + 20'h30;
localparam [19:0] TRC_SEQ            = TRC_CTRL + 20'h34;
localparam [19:0] TRC_WINDOW         = TRC_CTRL + 20'h38;
localparam [19:0] TRC_READ_INDEX     = TRC_CTRL + 20'h40;
localparam [19:0] TRC_DATA0          = TRC_CTRL + 20'h44;
localparam [19:0] H2C_BASE_LO        = MST_REG_DMA + 20'h010;
localparam [19:0] H2C_BASE_HI        = MST_REG_DMA + 20'h014;
localparam [19:0] H2C_SIZE           = MST_REG_DMA + 20'h018;
localparam [19:0] H2C_PROD           = MST_REG_DMA + 20'h01c;
localparam [19:0] H2C_CONS           = MST_REG_DMA + 20'h020;

localparam longint EVENT_RING_BASE   = 64'h0010_0000;
localparam int     EVENT_RING_LOG2   = 8;
localparam int     ORDER_RECORD      = 3;

// Margin kept at both ends of the buffer when looking for missing entries, the model's stamp span
localparam int     STAMP_WINDOW      = 16;

// Cycle-counter origin: the last edge on which the engine's reset is high
always @(posedge clk) if (engine_rst) sb.instr.origin = edge_count + 1;

// COUNTERS

task automatic read_counter(int s, int index, output longint value);
  bit [31:0] low, high;
  axil.read_ok(INS_COUNTERS + 20'(s * 64 + index * 8), low);
  axil.read_ok(INS_COUNTERS + 20'(s * 64 + index * 8 + 4), high);
  value = {high[15:0], low};
endtask

// Every counter of the first n sessions against the model, or zero without instrumentation
task automatic check_counters(int sessions, string when);
  string names[COUNTERS] = '{"arms", "commits", "aborts", "late-field misses", "retransmits", "throttled ARMs"};
  string line;
  line = "";
  drain(100);
  for (int s = 0; s < sessions; s++)
    for (int i = 0; i < COUNTERS; i++) begin
      longint value, expected;
      read_counter(s, i, value);
      expected = (INSTR_EN != 0) ? sb.instr.counters[s][i] : 0;
      if (value != expected)
        tb_error($sformatf("%s: session %0d counter of %s reads %0d, model %0d", when, s, names[i], value, expected));
      line = {line, $sformatf(" %0d", value)};
    end
  $display("counters %s:%s", when, line);
endtask

// EVENT RING ORDER RECORDS

function automatic longint mem_le(longint unsigned addr, int bytes);
  longint value;
  value = 0;
  for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | longint'(host_mem.peek(addr + i));
  return value;
endfunction

// Each record of the ring against the model's record of its order, and no model record missing
task automatic check_order_records(output int checked);
  bit [31:0] produced;
  bit seen[int];
  checked = 0;
  drain(200);
  axil.read_ok(REG_EVENT_PROD, produced);
  if (produced > (1 << EVENT_RING_LOG2)) tb_error($sformatf("event ring wrapped (%0d records), test too long", produced));
  for (int i = 0; i < produced && i < (1 << EVENT_RING_LOG2); i++) begin
    longint unsigned at;
    int id;
    order_record_t r;
    at = EVENT_RING_BASE + 32 * i;
    if (host_mem.peek(at) != ORDER_RECORD) continue;
    id = int'(mem_le(at + 4, 2));
    if (INSTR_EN == 0) begin
      tb_error($sformatf("order record for order %0d without instrumentation", id));
      continue;
    end
    if (!sb.instr.records.exists(id)) begin
      tb_error($sformatf("event record %0d is for order %0d, which the model does not know", i, id));
      continue;
    end
    r = sb.instr.records[id];
    seen[id] = 1'b1;
    checked++;
    if (host_mem.peek(at + 1) != r.session || host_mem.peek(at + 2) != r.status || host_mem.peek(at + 3) != r.tmpl)
      tb_error($sformatf("order %0d record: session %0d status %0d template %0d, model %0d %0d %0d", id,
                         host_mem.peek(at + 1), host_mem.peek(at + 2), host_mem.peek(at + 3), r.session, r.status, r.tmpl));
    if (mem_le(at + 8, 8) != r.arm_ts || mem_le(at + 16, 8) != r.first_ts || mem_le(at + 24, 8) != r.last_ts)
      tb_error($sformatf("order %0d record: arm %0d first %0d last %0d, model %0d %0d %0d", id, mem_le(at + 8, 8),
                         mem_le(at + 16, 8), mem_le(at + 24, 8), r.arm_ts, r.first_ts, r.last_ts));
  end
  if (INSTR_EN != 0)
    foreach (sb.instr.records[id]) if (!seen.exists(id)) tb_error($sformatf("no order record for order %0d", id));
endtask

// TRACE BUFFER

trace_cfg_t trace_cfg;
longint     trace_restart;   // cycle count of the restart

task automatic trace_start(trace_cfg_t c);
  drain(100);
  trace_cfg = c;
  axil.write_ok(TRC_PRE, c.pre);
  axil.write_ok(TRC_ENABLE, {27'd0, c.enable});
  axil.write_ok(TRC_MASK, {16'd0, c.mask});
  axil.write_ok(TRC_SESSION, {26'd0, c.session});
  axil.write_ok(TRC_FIRST_LIMIT, c.first_limit);
  axil.write_ok(TRC_LAST_LIMIT, c.last_limit);
  axil.write_ok(TRC_SEQ, {24'd0, c.seq_b, c.seq_a});
  axil.write_ok(TRC_WINDOW, c.window);
  axil.write_ok(TRC_CTRL, 32'd1);
  trace_restart = sb.instr.stamp(edge_count);
  drain(50);
endtask

function automatic trace_cfg_t trace_config(int pre, bit [4:0] enable);
  trace_cfg_t c;
  c = '{default: 0};
  c.pre = pre;
  c.enable = enable;
  return c;
endfunction

task automatic trace_wait_done(int timeout = 20000);
  bit [31:0] status;
  repeat (timeout / 50) begin
    axil.read_ok(TRC_STATUS, status);
    if (status[2]) return;
    wait_edges(50);
  end
  tb_error($sformatf("trace not done after %0d edges, status %b", timeout, status[2:0]));
endtask

function automatic trace_event_t entry_event(bit [127:0] entry);
  trace_event_t e;
  e.at = longint'(entry[127:64]);
  e.kind = entry[63:60];
  e.tag = entry[59:58];
  e.session = entry[57:52];
  e.order_id = entry[51:36];
  e.status = entry[35:32];
  e.data = entry[31:0];
  return e;
endfunction

function automatic bit entry_matches(trace_event_t m, trace_event_t e);
  if (m.kind != e.kind || m.session != e.session) return 1'b0;
  if (m.exact ? e.at != m.at : (e.at < m.at || e.at > m.at + m.span)) return 1'b0;
  if (m.order_fields && (m.tag != e.tag || m.order_id != e.order_id)) return 1'b0;
  if (m.kind <= TRC_REJECT && m.status != e.status) return 1'b0;
  if ((m.kind == TRC_FIRST_WORD || m.kind == TRC_LAST_WORD) && m.data != e.data) return 1'b0;
  return 1'b1;
endfunction

function automatic string event_text(trace_event_t e);
  return $sformatf("type %0d at %0d tag %0d session %0d order %0d status %0d data %0d", e.kind, e.at, e.tag,
                   e.session, e.order_id, e.status, e.data);
endfunction

// Model events since the restart, in time order
function automatic void model_events(output trace_event_t events[$]);
  events = {};
  foreach (sb.instr.events[i]) if (sb.instr.events[i].at > trace_restart) events.push_back(sb.instr.events[i]);
  events.sort(e) with (e.at);
endfunction

// The buffer after its stop: indices and counts, every entry against the model, the trigger entry
// against the model's first triggering event, and no earlier entry that meets the trigger
task automatic trace_check(string name, bit forced = 1'b0);
  bit [31:0] status, write_index, fill, trigger_index, drops, word;
  trace_event_t model[$], entries[$];
  bit used[$];
  int oldest, position, model_trigger, matched_trigger, strays, missing;
  longint last_a, low, high;

  drain(100);
  axil.read_ok(TRC_STATUS, status);
  axil.read_ok(TRC_WRITE_INDEX, write_index);
  axil.read_ok(TRC_FILL, fill);
  axil.read_ok(TRC_TRIG_INDEX, trigger_index);
  axil.read_ok(TRC_DROPS, drops);
  $display("trace %s: status %b, write index %0d, fill %0d, trigger index %0d, %0d dropped", name, status[2:0],
           write_index, fill, trigger_index, drops);
  if (status[2:0] != 3'b110) tb_error($sformatf("trace %s: status %b, done expected", name, status[2:0]));
  if (drops != 0) tb_error($sformatf("trace %s: %0d events dropped", name, drops));
  if (((write_index - trigger_index) & (TRACE_DEPTH - 1)) != ((TRACE_DEPTH - trace_cfg.pre) & (TRACE_DEPTH - 1)))
    tb_error($sformatf("trace %s: %0d entries from the trigger on, %0d expected", name,
                       (write_index - trigger_index) & (TRACE_DEPTH - 1), TRACE_DEPTH - trace_cfg.pre));
  if (fill == 0 || fill > TRACE_DEPTH) begin
    tb_error($sformatf("trace %s: fill %0d", name, fill));
    return;
  end

  // readout, oldest first
  oldest = (write_index - fill) & (TRACE_DEPTH - 1);
  axil.write_ok(TRC_READ_INDEX, oldest);
  for (int i = 0; i < fill; i++) begin
    bit [127:0] entry;
    for (int w = 0; w < 4; w++) begin
      axil.read_ok(TRC_DATA0 + 20'(4 * w), word);
      entry[32*w+:32] = word;
    end
    entries.push_back(entry_event(entry));
  end
  position = (trigger_index - oldest) & (TRACE_DEPTH - 1);
  if (fill == TRACE_DEPTH ? position != trace_cfg.pre : position > trace_cfg.pre)
    tb_error($sformatf("trace %s: %0d entries before the trigger, pre-trigger depth %0d, fill %0d", name, position,
                       trace_cfg.pre, fill));

  // every entry is a distinct model event
  model_events(model);
  foreach (model[i]) used.push_back(1'b0);
  strays = 0;
  missing = 0;
  matched_trigger = -1;
  foreach (entries[i]) begin
    int found;
    found = -1;
    foreach (model[k])
      if (!used[k] && entry_matches(model[k], entries[i])) begin
        found = k;
        break;
      end
    if (found < 0) begin
      strays++;
      if (strays <= 10) tb_error($sformatf("trace %s: entry %0d (%s) is no model event", name, i, event_text(entries[i])));
    end else begin
      used[found] = 1'b1;
      if (i == position) matched_trigger = found;
    end
  end

  // none missing between the first and the last entry
  low = (fill < TRACE_DEPTH) ? trace_restart : entries[0].at + STAMP_WINDOW;
  high = entries[entries.size()-1].at - STAMP_WINDOW;
  foreach (model[k])
    if (!used[k] && model[k].at > low && model[k].at < high) begin
      missing++;
      if (missing <= 10) tb_error($sformatf("trace %s: model event %s is not in the buffer", name, event_text(model[k])));
    end
  if (strays > 10 || missing > 10)
    tb_error($sformatf("trace %s: %0d entries are no model event and %0d model events are missing in all", name, strays,
                       missing));

  // trigger entry, and no earlier entry that meets the trigger
  model_trigger = -1;
  last_a = -1;
  foreach (model[k]) begin
    if (!forced && trace_fires(trace_cfg, model[k], last_a)) begin
      model_trigger = k;
      break;
    end
    if (model[k].kind == trace_cfg.seq_a) last_a = model[k].at;
  end
  if (forced) begin
    model_trigger = matched_trigger;
    if (position != 0) tb_error($sformatf("trace %s: forced trigger on entry %0d, the first expected", name, position));
  end
  if (model_trigger < 0) tb_error($sformatf("trace %s: the model finds no trigger event", name));
  else if (matched_trigger != model_trigger)
    tb_error($sformatf("trace %s: trigger entry %s, model %s", name,
                       (position < entries.size()) ? event_text(entries[position]) : "missing",
                       event_text(model[model_trigger])));
  else $display("trace %s: trigger on %s", name, event_text(model[model_trigger]));
  last_a = -1;
  for (int i = 0; i < position && i < entries.size(); i++) begin
    if (!forced && trace_fires(trace_cfg, entries[i], last_a))
      tb_error($sformatf("trace %s: entry %0d (%s) meets the trigger ahead of the trigger entry", name, i,
                         event_text(entries[i])));
    if (entries[i].kind == trace_cfg.seq_a) last_a = entries[i].at;
  end
endtask

// After the stop nothing more is written
task automatic trace_check_stopped(string name);
  bit [31:0] write_before, fill_before, write_after, fill_after, status;
  mst_strat_beat last;
  axil.read_ok(TRC_WRITE_INDEX, write_before);
  axil.read_ok(TRC_FILL, fill_before);
  for (int k = 0; k < 4; k++) begin
    wait_tag_free(2'(k));
    send_order(2'(k), 0, TMPL_MIN, last);
  end
  drain(100);
  axil.read_ok(TRC_WRITE_INDEX, write_after);
  axil.read_ok(TRC_FILL, fill_after);
  axil.read_ok(TRC_STATUS, status);
  if (write_after != write_before || fill_after != fill_before || status[2:0] != 3'b110)
    tb_error($sformatf("trace %s: write index %0d to %0d, fill %0d to %0d, status %b after the stop", name,
                       write_before, write_after, fill_before, fill_after, status[2:0]));
endtask

// ORDER TRAFFIC

// n orders of one template on one session, one every 'spacing' edges from the first, four tags in turn
task automatic order_stream(int s, int t, int n, int spacing);
  mst_strat_beat b;
  mst_template tp;
  longint base;
  tp = sb.tmpl[s][t];
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  base = edge_count + 4;
  for (int k = 0; k < n; k++) begin
    longint at;
    int f;
    at = base + longint'(k) * spacing;
    b = arm(2'(k % 4), s, t, at, tp.field_count() == 0);
    f = 0;
    foreach (tp.field[i])
      if (tp.field[i].valid) begin
        f++;
        b = field(2'(k % 4), s, i, random_value(tp, i), at + f, f == tp.field_count());
      end
  end
  wait_beat(b);
  drain(100);
endtask

// Speculative order whose field 3 never comes, so it misses its deadline on the wire
task automatic missed_order(bit [1:0] tag, int s);
  mst_strat_beat b;
  wait_tag_free(tag);
  b = arm(tag, s, TMPL_BIN_BAL);
  for (int i = 0; i < 3; i++) b = field(tag, s, i, random_value(sb.tmpl[s][TMPL_BIN_BAL], i));
  wait_tag_free(tag);
endtask

// Conservative order whose commit comes 'delay' edges after its ARM
task automatic slow_commit_order(bit [1:0] tag, int s, int t, int delay);
  mst_strat_beat a, b;
  mst_template tp;
  tp = sb.tmpl[s][t];
  wait_tag_free(tag);
  a = arm(tag, s, t, edge_count + 3);
  foreach (tp.field[i]) if (tp.field[i].valid) b = field(tag, s, i, random_value(tp, i));
  b = ctrl(tag, s, 1'b1, 1'b0, a.at_edge + delay);
  wait_tag_free(tag);
endtask

// TESTS

// Every outcome and a retransmission on three sessions, the counters read after each group, cleared,
// and counted again
task automatic test_instr_counters();
  mst_strat_beat a, b;
  longint latency, value, earliest, latest;
  bit lane4;
  bit [31:0] low, high;
  bit [1:0] resp;
  setup_sessions(3, 1'b1, 32'h2100_0000, 1'b0, 64'b110);
  host_timers(40, 1000, 40, 20, 60000);

  // sent, speculative and conservative
  order_round(3, 4, TMPL_BIN_BAL);
  check_counters(3, "sent orders");

  // strategy aborts in the frame and before the start, commit and abort on one beat
  probe_start(0, TMPL_BIN_BAL, latency, lane4);
  aborted_order(0, TMPL_BIN_BAL, 9, latency);
  aborted_order(0, TMPL_BIN_BAL, -2, latency);
  wait_tag_free(2'd2);
  a = arm(2'd2, 1, TMPL_BIN);
  b = ctrl(2'd2, 1, 1'b1, 1'b1);
  wait_tag_free(2'd2);
  check_counters(3, "aborted orders");

  // range, late field on the wire, commit with a field missing, repeated commit
  wait_tag_free(2'd3);
  a = arm(2'd3, 1, TMPL_MIN);
  b = field(2'd3, 1, 0, sb.tmpl[1][TMPL_MIN].field[0].limit + 1, 0, 1'b1);
  missed_order(2'd0, 0);
  wait_tag_free(2'd1);
  a = arm(2'd1, 1, TMPL_BIN);
  b = ctrl(2'd1, 1, 1'b1, 1'b0);
  wait_tag_free(2'd1);
  a = arm(2'd1, 2, TMPL_MIN);
  b = field(2'd1, 2, 0, 64'd5, 0, 1'b0);
  b = ctrl(2'd1, 2, 1'b1, 1'b0, edge_count + 4);
  b = ctrl(2'd1, 2, 1'b1, 1'b0, edge_count + 5);
  wait_tag_free(2'd1);

  // commit on the ARM of a template without late fields
  template_must_load(2, TMPL_PAD, order_template(PAD_BASE));
  wait_tag_free(2'd1);
  a = arm(2'd1, 2, TMPL_PAD, 0, 1'b1);
  wait_tag_free(2'd1);

  // a rejected ARM counts no arm
  wait_tag_free(2'd2);
  a = arm(2'd2, 2, 7);
  wait_tag_free(2'd2);
  check_counters(3, "range, late and refused beats");

  // one dropped order resent after its timeout
  peer.drop_in_count = 1;
  conservative_orders(1, TMPL_BIN, 1);
  wait_retransmissions(1, 20000);
  check_counters(3, "retransmission");

  // session reset with an order open
  wait_tag_free(2'd0);
  a = arm(2'd0, 2, TMPL_BIN);
  wait_beat(a);
  wait_edges(4);
  session_command(2, MST_CMD_ABORT, 32'd0, 1'b0);
  sb.session_reset(2, edge_count);
  wait_tag_free(2'd0);
  check_counters(3, "session reset");

  // records and contexts, the cycle counter, refused accesses
  axil.read_ok(INS_RECORD_DROPS, low);
  axil.read_ok(INS_CONTEXT_LOSSES, high);
  if (low != 0 || high != 0) tb_error($sformatf("%0d order records dropped, %0d contexts overwritten", low, high));
  earliest = sb.instr.stamp(edge_count);
  axil.read_ok(INS_CYCLE_LO, low);
  axil.read_ok(INS_CYCLE_HI, high);
  latest = sb.instr.stamp(edge_count);
  value = {high, low};
  if (value < earliest || value > latest)
    tb_error($sformatf("cycle counter reads %0d between cycle counts %0d and %0d", value, earliest, latest));
  axil.write(INS_COUNTERS + 20'h8, 32'd1, resp);
  if (resp == MST_RESP_OKAY) tb_error("write to a counter accepted");
  axil.read(INS_COUNTERS + 20'h2, low, resp);
  if (resp == MST_RESP_OKAY) tb_error("unaligned counter read accepted");
  axil.read(INS_COUNTERS + 20'h1020, low, resp);
  if (resp == MST_RESP_OKAY) tb_error("read of an unknown counter offset accepted");

  // clear, then count again from zero
  drain(100);
  axil.write_ok(INS_COUNTER_CLEAR, 32'd1);
  sb.instr.clear_counters();
  check_counters(3, "after the clear");
  order_round(2, 2, TMPL_MIN);
  missed_order(2'd0, 0);
  check_counters(3, "orders after the clear");
endtask

// Arm, first-word and last-word timestamps of order records against the strategy driver and the
// PCS model, for speculative, conservative, aborted and late-missed orders
task automatic test_instr_timestamps();
  mst_strat_beat a, b;
  longint latency;
  bit lane4;
  int checked;
  setup_sessions(2, 1'b1, 32'h2200_0000, 1'b0, 64'b10);
  event_ring_setup();

  order_round(2, 2, TMPL_BIN_BAL);
  slow_commit_order(2'd0, 1, TMPL_BIN, 40);
  probe_start(0, TMPL_BIN_BAL, latency, lane4);
  aborted_order(0, TMPL_BIN_BAL, 9, latency);
  aborted_order(0, TMPL_BIN_BAL, 0, latency);
  aborted_order(0, TMPL_BIN_BAL, -2, latency);
  missed_order(2'd2, 0);

  // conservative, aborted before its start and committed with a field missing
  wait_tag_free(2'd3);
  a = arm(2'd3, 1, TMPL_BIN);
  b = field(2'd3, 1, 0, 64'd7);
  b = ctrl(2'd3, 1, 1'b0, 1'b1, edge_count + 12);
  wait_tag_free(2'd3);
  a = arm(2'd3, 1, TMPL_BIN);
  b = ctrl(2'd3, 1, 1'b1, 1'b0);
  wait_tag_free(2'd3);
  order_round(2, 1, TMPL_MIN);

  check_order_records(checked);
  $display("%0d order records checked", checked);
  if (INSTR_EN != 0 && checked < 14) tb_error($sformatf("%0d order records checked, 14 or more expected", checked));
  check_counters(2, "end of test");
endtask

// Triggers on an event mask, a session, first-word and last-word latency and a two-event sequence,
// each with a pre-trigger depth, then a forced trigger. Session 0 is speculative, session 1
// conservative.
task automatic test_trace_triggers();
  trace_cfg_t c;
  mst_strat_beat a;
  setup_sessions(2, 1'b1, 32'h2300_0000, 1'b0, 64'b10);

  // late-field miss, with a rejected ARM and aborts ahead of it
  c = trace_config(4000, 5'b00001);
  c.mask = 16'h1 << TRC_LATE_MISS;
  trace_start(c);
  order_stream(0, TMPL_MIN, 12, 14);
  wait_tag_free(2'd1);
  a = arm(2'd1, 0, 7);
  aborted_order(0, TMPL_BIN_BAL, 9, 3);
  missed_order(2'd2, 0);
  order_stream(0, TMPL_MIN, 24, 14);
  trace_wait_done();
  trace_check("mask");
  trace_check_stopped("mask");

  // any event of session 1
  c = trace_config(4060, 5'b10000);
  c.session = 6'd1;
  trace_start(c);
  order_stream(0, TMPL_MIN, 6, 14);
  slow_commit_order(2'd0, 1, TMPL_MIN, 10);
  order_stream(0, TMPL_MIN, 10, 14);
  trace_wait_done();
  trace_check("session");

  // sent orders of session 1 only
  c = trace_config(4060, 5'b10001);
  c.session = 6'd1;
  c.mask = 16'h1 << TRC_SENT;
  trace_start(c);
  order_stream(0, TMPL_MIN, 6, 14);
  slow_commit_order(2'd0, 1, TMPL_MIN, 10);
  order_stream(0, TMPL_MIN, 10, 14);
  trace_wait_done();
  trace_check("mask and session");

  // first word over 20 cycles after the arm
  c = trace_config(4050, 5'b00010);
  c.first_limit = 20;
  trace_start(c);
  order_stream(0, TMPL_MIN, 8, 14);
  slow_commit_order(2'd0, 1, TMPL_MIN, 40);
  order_stream(0, TMPL_MIN, 12, 14);
  trace_wait_done();
  trace_check("first-word latency");

  // last word over 16 cycles after the arm, reached by the longer frame
  c = trace_config(4050, 5'b00100);
  c.last_limit = 16;
  trace_start(c);
  order_stream(0, TMPL_MIN, 8, 14);
  order_stream(0, TMPL_BIN_BAL, 1, 14);
  order_stream(0, TMPL_MIN, 12, 14);
  trace_wait_done();
  trace_check("last-word latency");

  // last word within 12 cycles of a first word: long frames take 16, the short one 9
  c = trace_config(4050, 5'b01000);
  c.seq_a = TRC_FIRST_WORD;
  c.seq_b = TRC_LAST_WORD;
  c.window = 12;
  trace_start(c);
  order_stream(0, TMPL_BIN_BAL, 6, 24);
  order_stream(0, TMPL_MIN, 1, 14);
  order_stream(0, TMPL_BIN_BAL, 12, 24);
  trace_wait_done();
  trace_check("sequence");

  // retransmission of a lost order
  c = trace_config(4080, 5'b00001);
  c.mask = 16'h1 << TRC_RETRANSMIT;
  trace_start(c);
  order_stream(0, TMPL_MIN, 4, 14);
  peer.drop_in_count = 1;
  order_stream(0, TMPL_MIN, 1, 14);
  wait_retransmissions(sb.retransmits + 1, 60000);
  order_stream(0, TMPL_MIN, 6, 14);
  trace_wait_done();
  trace_check("retransmission");

  // forced trigger on the next event
  c = trace_config(4090, 5'b00000);
  trace_start(c);
  axil.write_ok(TRC_CTRL, 32'd2);
  order_stream(0, TMPL_MIN, 4, 14);
  trace_wait_done();
  trace_check("forced", 1'b1);
  check_counters(2, "end of test");
endtask

// More than a buffer of events ahead of the trigger, so the write index wraps
task automatic test_trace_wrap();
  trace_cfg_t c;
  setup_sessions(1, 1'b1, 32'h2400_0000, 1'b0);
  c = trace_config(300, 5'b00001);
  c.mask = 16'h1 << TRC_LATE_MISS;
  trace_start(c);
  order_stream(0, TMPL_MIN, 900, 12);
  missed_order(2'd0, 0);
  order_stream(0, TMPL_MIN, 780, 12);
  trace_wait_done(40000);
  trace_check("wrap");
  trace_check_stopped("wrap");
  check_counters(1, "end of test");
endtask

// Registers of the instrumentation as the build gives them: they hold what was written, or read
// zero and ignore writes without instrumentation
task automatic test_instr_registers();
  bit [31:0] value;
  mst_strat_beat last;
  int checked;
  bit [19:0] writable[7] = '{TRC_PRE, TRC_MASK, TRC_SESSION, TRC_FIRST_LIMIT, TRC_LAST_LIMIT, TRC_SEQ, TRC_WINDOW};
  bit [31:0] pattern[7] = '{32'h0000_0abc, 32'h0000_01a5, 32'h0000_002a, 32'h1234_5678, 32'h0000_9abc, 32'h0000_0076,
                            32'h0000_1000};
  setup_sessions(2, 1'b1, 32'h2500_0000, 1'b0, 64'b10);
  event_ring_setup();
  axil.read_ok(REG_BUILD, value);
  if (value[1] != (INSTR_EN != 0)) tb_error($sformatf("BUILD reads %08h with INSTR_EN %0d", value, INSTR_EN));

  foreach (writable[i]) begin
    axil.write_ok(writable[i], pattern[i]);
    axil.read_ok(writable[i], value);
    if (value != ((INSTR_EN != 0) ? pattern[i] : 32'd0))
      tb_error($sformatf("trace register %05h reads %08h after writing %08h", writable[i], value, pattern[i]));
  end
  axil.write_ok(TRC_ENABLE, 32'd0);
  axil.write_ok(TRC_PRE, 32'd0);
  order_round(2, 3, TMPL_BIN_BAL);
  if (INSTR_EN == 0) begin
    foreach (writable[i]) begin
      axil.read_ok(writable[i], value);
      if (value != 0) tb_error($sformatf("trace register %05h reads %08h without instrumentation", writable[i], value));
    end
    for (bit [19:0] offset = 20'h04; offset <= 20'h18; offset += 4) begin
      axil.read_ok(TRC_CTRL + offset, value);
      if (value != 0) tb_error($sformatf("trace register %05h reads %08h without instrumentation", TRC_CTRL + offset, value));
    end
    for (int w = 0; w < 4; w++) begin
      axil.read_ok(TRC_DATA0 + 20'(4 * w), value);
      if (value != 0) tb_error($sformatf("trace data word %0d reads %08h without instrumentation", w, value));
    end
    axil.read_ok(INS_CYCLE_LO, value);
    if (value != 0) tb_error($sformatf("instrumentation cycle counter reads %08h without instrumentation", value));
  end else begin
    axil.read_ok(TRC_FILL, value);
    if (value == 0) tb_error("trace buffer empty after orders");
  end
  check_counters(2, "after orders");
  check_order_records(checked);
  $display("%0d order records checked", checked);
  if (INSTR_EN != 0 && checked != 6) tb_error($sformatf("%0d order records, 6 expected", checked));
endtask

// LATE-FIELD DEADLINES IN LANE-4 FRAMES

localparam int TMPL_PAD     = 6;    // conditioning frame, no late fields
localparam int PAD_BASE     = 10;   // payload bytes of the shortest conditioning frame
localparam int PAD_ATTEMPTS = 16;

int lane4_pad = 0;

// One conditioning order of PAD_BASE + pad payload bytes on session 0, which leaves the MAC's lane
// plan at the end of its frame, then one deadline case aimed at a lane-4 start after an idle gap.
// A late field whose deadline passes before the start ends its order with no frame. Such a case hits
// when the model ends it on the start decision edge of the aimed start.
task automatic lane4_case(int s, int t, int index, int slip, int pad, output bit hit, output int lane,
                          output longint seen_start, output longint aimed_start);
  mst_template tp;
  mst_strat_beat a, b, target;
  mst_order o;
  mst_wire_frame w;
  longint arm_edge, deadline;
  int k;
  bit unsent;

  template_must_load(0, TMPL_PAD, order_template(PAD_BASE + pad));
  wait_tag_free(2'd2);
  b = arm(2'd2, 0, TMPL_PAD, 0, 1'b1);
  wait_tag_free(2'd2);
  wait_tag_free(2'd1);
  drain(100);
  pcs.tx_starts.delete();

  tp = sb.tmpl[s][t];
  arm_edge = edge_count + 3;
  aimed_start = arm_edge + 3;
  deadline = aimed_start + field_deadline(sb.cfg[s], tp, index, 1'b1);
  a = arm(2'd1, s, t, arm_edge);
  k = 0;
  foreach (tp.field[i])
    if (tp.field[i].valid && i != index) b = field(2'd1, s, i, random_value(tp, i), arm_edge + 1 + k++);
  if (deadline + slip <= arm_edge + k) tb_error($sformatf("deadline edge %0d leaves no room for the other fields", deadline));
  target = field(2'd1, s, index, random_value(tp, index), deadline + slip, 1'b1);
  wait_beat(target);
  o = sb.open_order[1];
  unsent = slip > 0 && deadline + 1 < aimed_start;
  if (target.accepted_edge != deadline + slip)
    tb_error($sformatf("field accepted on edge %0d, aimed at %0d", target.accepted_edge, deadline + slip));
  wait_tag_free(2'd1);
  w = null;
  while (pcs.tx_starts.size() > 0 && w == null) begin
    w = pcs.tx_starts.pop_front();
    if (w.start_edge < arm_edge) w = null;
  end
  lane = -1;
  seen_start = -1;
  if (w != null) begin
    lane = w.lane4 ? 4 : 0;
    seen_start = w.start_edge;
    hit = !unsent && w.lane4 && w.start_edge == aimed_start;
  end else hit = unsent && o != null && o.planned_start == aimed_start;
endtask

task automatic test_lane4_deadline();
  int cases[4][2] = '{'{TMPL_BIN, 2}, '{TMPL_BIN_BAL, 3}, '{TMPL_ASC_BAL, 0}, '{TMPL_FIX_ONE, 1}};
  int reached, lane;
  longint seen_start, aimed_start;

  // session 1 carries the VLAN tag
  setup_sessions(2, 1'b1, 32'h2600_0000);
  reached = 0;
  foreach (cases[c])
    for (int s = 0; s < 2; s++)
      for (int slip = 0; slip < 2; slip++) begin
        bit hit;
        int pad;
        hit = 1'b0;
        for (int attempt = 0; attempt < PAD_ATTEMPTS && !hit; attempt++) begin
          pad = (lane4_pad + attempt) % 8;
          lane4_case(s, cases[c][0], cases[c][1], slip, pad, hit, lane, seen_start, aimed_start);
          if (lane >= 0)
            $display("lane-4 case template %0d field %0d session %0d slip %0d, conditioning %0d bytes: start in lane %0d on edge %0d, aimed at lane 4 on %0d%s",
                     cases[c][0], cases[c][1], s, slip, PAD_BASE + pad, lane, seen_start, aimed_start, hit ? ", hit" : "");
          else
            $display("lane-4 case template %0d field %0d session %0d slip %0d, conditioning %0d bytes: no frame, the order ended at its start decision%s",
                     cases[c][0], cases[c][1], s, slip, PAD_BASE + pad,
                     hit ? ", on the edge before the aimed start as the model predicts (the lane is not visible)" : "");
        end
        if (hit) begin
          lane4_pad = pad;
          reached++;
        end else tb_error($sformatf("lane-4 case of template %0d, session %0d, slip %0d never started in lane 4 as aimed",
                                    cases[c][0], s, slip));
      end
  $display("%0d of 16 lane-4 deadline cases reached", reached);
endtask

// PROTOCOL MODEL COUNTEREXAMPLES

// A blocked order raises the persist timer, is aborted, and a close sends the FIN. Once the FIN is
// acknowledged nothing is left to send, so the engine must stay quiet. A stale persist timer would
// keep sending probes below the peer's RCV.NXT.
task automatic test_stale_persist();
  mst_strat_beat last, b;
  int probes_before, fin_frame, stale;
  bit [31:0] fin_ack;
  setup_sessions(1, 1'b0, 32'h2700_0000, 1'b0);
  host_timers(40, 1000, 20, 10, 60000);
  peer.auto_close = 1'b0;
  send_order(2'd0, 0, TMPL_BIN, last);
  wait_tag_free(2'd0);
  drain(200);

  // zero window, then an order that waits for it
  peer.set_window(0, 16'd0, edge_count);
  wait_edges(200);
  sb.window_blocked[0] = 1'b1;
  probes_before = peer.conn[0].probes;
  send_order(2'd1, 0, TMPL_BIN, last);
  wait_beat(last);
  for (int n = 0; n < 6000 && peer.conn[0].probes == probes_before; n++) @(negedge clk);
  if (peer.conn[0].probes == probes_before) tb_error("no persist probe while the order waited for the window");

  // abort the waiting order and close
  b = ctrl(2'd1, 0, 1'b0, 1'b1);
  wait_tag_free(2'd1);
  sb.window_blocked[0] = 1'b0;
  session_command(0, MST_CMD_CLOSE, 32'd0, 1'b0);
  sb.sendable[0] = 1'b0;
  for (int n = 0; n < 6000 && peer.conn[0].fins == 0; n++) @(negedge clk);
  if (peer.conn[0].fins == 0) begin
    tb_error("no FIN within 6000 edges of the close");
    return;
  end
  fin_frame = peer.conn[0].frames_in.size();
  fin_ack = peer.conn[0].rcv_nxt;
  $display("FIN reached the peer on edge %0d after %0d probes", edge_count, peer.conn[0].probes - probes_before);

  // nothing but a FIN repeat after that, for more than three backed-off persist intervals
  wait_edges(12000);
  stale = 0;
  for (int i = fin_frame; i < peer.conn[0].frames_in.size(); i++) begin
    parsed_t p;
    p = parse_frame(peer.conn[0].frames_in[i]);
    if (p.ok && !p.h.flags[0]) begin
      stale++;
      if (stale <= 4)
        $display("segment after the FIN: SEQ %08h, %0d bytes, flags %02h, peer RCV.NXT %08h", p.h.seq, p.payload_len,
                 p.h.flags, fin_ack);
    end
  end
  if (stale != 0) tb_error($sformatf("%0d segments left after the FIN was acknowledged", stale));
endtask

// One-block orders whose ACK is delayed across the retransmission timeout, one edge further each
// time, so that an ACK meets the retransmission lookup of its own segment. RTO_MIN and RTO_MAX hold
// the timeout at 20 ticks of 40 cycles.
task automatic test_release_lookup();
  mst_strat_beat last;
  int resent, retransmits_before, first_delay, last_delay;
  setup_sessions(1, 1'b0, 32'h2800_0000, 1'b0);
  host_timers(40, 1000, 20, 20, 20);
  resent = 0;
  first_delay = 0;
  last_delay = 0;
  for (int delay = 720; delay < 900; delay++) begin
    retransmits_before = sb.retransmits;
    peer.delay_edges = delay;
    pcs.tx_starts.delete();
    send_order(2'(delay % 4), 0, TMPL_BIN, last);
    wait_tag_free(2'(delay % 4));
    drain(100, 40000);
    if (sb.retransmits > retransmits_before) begin
      resent++;
      if (first_delay == 0) first_delay = delay;
      last_delay = delay;
    end
  end
  peer.delay_edges = 20;
  conservative_orders(0, TMPL_BIN, 4);
  drain(300);
  $display("%0d of 180 orders retransmitted, delays %0d to %0d edges", resent, first_delay, last_delay);
  if (resent == 0 || resent == 180) tb_error($sformatf("the sweep did not cross the timeout (%0d of 180 resent)", resent));
  check_snd_nxt(0);
endtask

// DESIGN REVIEW ROWS

// Peer data arms the delayed ACK, and a speculative frame that carries the new ACK is aborted in its
// payload. The pending ACK must survive, so a pure ACK follows when the delayed-ACK timer ends.
task automatic test_delack_abort();
  bytes_t data;
  mst_wire_frame w;
  parsed_t p;
  bit [31:0] carried;
  setup_sessions(1, 1'b1, 32'h2900_0000, 1'b0);
  host_timers(40, 1000, 2000, 2000, 60000);
  axil.write_ok(REG_DELACK_TICKS, 32'd100);
  drain(200);

  for (int i = 0; i < 20; i++) data.push_back(8'(8'h61 + i));
  peer.send_data(0, data, edge_count);
  wait_edges(300);
  if (peer.conn[0].snd_una == peer.conn[0].snd_nxt) tb_error("peer data acknowledged before the delayed-ACK timer");

  pcs.tx_starts.delete();
  aborted_order(0, TMPL_BIN_BAL, 9, 3);
  w = null;
  while (pcs.tx_starts.size() > 0) w = pcs.tx_starts.pop_front();
  if (w == null || w.status == FRAME_GOOD || w.data.size() < 46) tb_error("no aborted order frame with its header");
  else begin
    carried = {w.data[42], w.data[43], w.data[44], w.data[45]};
    $display("aborted frame carried ACK %08h, peer data ends at %08h", carried, peer.conn[0].snd_nxt);
    if (carried != peer.conn[0].snd_nxt) tb_error("the aborted frame did not carry the pending ACK");
  end

  for (int n = 0; n < 8000 && peer.conn[0].snd_una != peer.conn[0].snd_nxt; n++) @(negedge clk);
  if (peer.conn[0].snd_una != peer.conn[0].snd_nxt)
    tb_error($sformatf("peer data not acknowledged after the aborted frame, ACK %08h, data ends at %08h",
                       peer.conn[0].snd_una, peer.conn[0].snd_nxt));
  else $display("pure ACK reached the peer on edge %0d", edge_count);
endtask

// Host segments on session 0 ask for more blocks than the order reserve leaves them, while the peer
// holds its ACKs. Orders on session 1 must still take their credit, and a lost one is resent from its
// copy. The reserve leaves the DMA 16 blocks, and each 1,040-byte segment needs 9.
localparam longint H2C_RING       = 64'h0020_0000;
localparam longint H2C_PAYLOAD    = 64'h0030_0000;
localparam int     H2C_SEGMENTS   = 12;
localparam int     H2C_LENGTH     = 1040;

task automatic h2c_segment(int index, int s, int length);
  longint unsigned payload, entry;
  payload = H2C_PAYLOAD + 64'(index) * 2048;
  entry = H2C_RING + 64'(index % 16) * 16;
  for (int i = 0; i < length; i++) host_mem.poke(payload + i, 8'(index * 7 + i));
  for (int i = 0; i < 8; i++) host_mem.poke(entry + i, payload[8*i+:8]);
  host_mem.poke(entry + 8, 8'(length));
  host_mem.poke(entry + 9, 8'(length >> 8));
  host_mem.poke(entry + 10, 8'(s));
  host_mem.poke(entry + 11, 8'h08);
  for (int i = 12; i < 16; i++) host_mem.poke(entry + i, 8'h00);
  axil.write_ok(H2C_PROD, index + 1);
endtask

task automatic test_host_blocks();
  bit [31:0] consumed;
  int sent, host_before;
  setup_sessions(2, 1'b0, 32'h2a00_0000, 1'b0);
  host_timers(40, 1000, 400, 400, 400);
  axil.write_ok(REG_ORDER_RESERVE, 32'd2032);
  axil.write_ok(H2C_BASE_LO, H2C_RING[31:0]);
  axil.write_ok(H2C_BASE_HI, H2C_RING[63:32]);
  axil.write_ok(H2C_SIZE, 32'd4);
  axil.write_ok(REG_DMA_CONTROL, 32'd1);
  drain(100);

  // segments that cannot all get blocks while their ACKs are held back
  peer.delay_edges = 3000;
  host_before = sb.host_frames;
  for (int k = 0; k < H2C_SEGMENTS; k++) h2c_segment(k, 0, H2C_LENGTH);
  wait_edges(600);
  $display("%0d host segments on the wire before the first ACK", sb.host_frames - host_before);
  if (sb.host_frames - host_before != 1)
    tb_error($sformatf("%0d host segments sent before the first ACK, the 16 blocks outside the reserve hold one",
                       sb.host_frames - host_before));

  // orders on the other session, one lost and resent
  sent = sb.order_frames;
  peer.drop_in_seq.push_back(32'h2b00_0001 + 5 * 64);
  conservative_orders(1, TMPL_BIN, 24);
  wait_retransmissions(1, 60000);
  if (sb.order_frames - sent != 24) tb_error($sformatf("%0d of 24 orders sent beside the host segments", sb.order_frames - sent));
  if (sb.outcome_count[MST_ST_REJ_BLOCKS] != 0) tb_error($sformatf("%0d arms refused for blocks", sb.outcome_count[MST_ST_REJ_BLOCKS]));

  // the host segments all leave once their blocks come back
  for (int n = 0; n < 200 && sb.host_frames - host_before < H2C_SEGMENTS; n++) wait_edges(500);
  axil.read_ok(H2C_CONS, consumed);
  $display("%0d host segments sent, transmit consumer index %0d", sb.host_frames - host_before, consumed);
  if (sb.host_frames - host_before != H2C_SEGMENTS)
    tb_error($sformatf("%0d of %0d host segments sent", sb.host_frames - host_before, H2C_SEGMENTS));
  peer.delay_edges = 20;
endtask

// SESSION RESET AT THE ARM CHECK

localparam int TMPL_FOLLOW = 6;   // 64 payload bytes and no late field, committed on its ARM

// Final status of every ARM from the status port, by order id
bit       arm_watch;
bit [3:0] arm_code[int];
int       arm_beats[int];

always @(posedge clk)
  if (arm_watch && status_valid === 1'b1 && status_code != MST_ST_PROTOCOL) begin
    if (!arm_beats.exists(status_order_id)) arm_beats[status_order_id] = 0;
    arm_beats[status_order_id]++;
    arm_code[status_order_id] = status_code;
  end

function automatic bit [3:0] port_code(int id);
  return arm_code.exists(id) ? arm_code[id] : 4'hf;
endfunction

function automatic bit [3:0] final_code(mst_strat_beat b);
  return (b.order_id < 0) ? 4'hf : port_code(b.order_id);
endfunction

// Host abort of session 0 with 'count' ARMs of TMPL_MIN on session 0, one per tag on consecutive
// edges from 'offset' edges after 'first', the first edge that can take the command's write. With
// gap > 0 an ARM of TMPL_FOLLOW on session 1 and the tag of the first ARM follows it by gap edges.
task automatic abort_with_arms(int offset, int count, int gap, output mst_strat_beat arms[$], output mst_strat_beat follow,
                               output longint first, output longint answer);
  arms = {};
  follow = null;
  @(negedge clk);
  first = edge_count + 4;
  for (int k = 0; k < count; k++) arms.push_back(arm(2'(k), 0, TMPL_MIN, first + offset + k));
  if (gap > 0) follow = arm(2'd0, 1, TMPL_FOLLOW, first + offset + gap, 1'b1);
  sb.reset_pending[0] = 1'b1;
  while (edge_count < first - 1) @(negedge clk);
  axil.write_ok(REG_CMD, {16'd0, 2'd0, 6'd0, 5'd0, MST_CMD_ABORT});
  @(negedge clk);
  answer = edge_count;
  sb.session_reset(0, answer);

  foreach (arms[k]) wait_beat(arms[k]);
  if (follow != null) wait_beat(follow);
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
  drain(100);
  sb.reset_pending[0] = 1'b0;
endtask

function automatic event_record_t model_order_record(int id);
  event_record_t r;
  order_record_t m;
  m = sb.instr.records[id];
  r.kind = EVENT_ORDER;
  r.session = 8'(m.session);
  r.status = 8'(m.status);
  r.tmpl = 8'(m.tmpl);
  r.index = 16'(id);
  r.arm_time = m.arm_ts;
  r.first_time = m.first_ts;
  r.last_time = m.last_ts;
  return r;
endfunction

// Session 0 is aborted by the host while ARMs come on every edge around the command's write, and
// the ARMs that its check ends SESSION_RESET are found from the session's counters. The tag of such
// an ARM is then taken again at once by a committed order of session 1. Every ARM must get exactly
// one order record, equal to the model's.
task automatic test_reset_arm_record();
  mst_strat_beat arms[$], follow;
  longint first, answer, arms_before, aborts_before, arms_after, aborts_after;
  bit [31:0] iss, record_drops, dma_drops, dma_drops_before, context_losses;
  int offset, latency, trials, resets, at_check, at_check_total, center, follows_freed, follows_sent;
  int records[int];
  bit refused;
  string line;

  setup_sessions(2, 1'b0, 32'h2400_0000, 1'b0);
  template_must_load(1, TMPL_FOLLOW, order_template(64));
  event_ring_log2 = 8;
  event_cons = 0;
  axil.write_ok(REG_EVENT_BASE_LO, EVENT_RING_ADDR[31:0]);
  axil.write_ok(REG_EVENT_BASE_HI, EVENT_RING_ADDR[63:32]);
  axil.write_ok(REG_EVENT_SIZE, event_ring_log2);
  axil.write_ok(REG_DMA_CONTROL, DMA_EVENT_RING);
  axil.read_ok(REG_DMA_EVENT_DROPS, dma_drops_before);
  arm_watch = 1'b1;
  iss = 32'h2600_0000;
  drain(100);

  // sweep of four ARMs a trial until the ARMs pass the command's answer
  latency = 0;
  trials = 0;
  center = 0;
  at_check_total = 0;
  for (offset = -2; trials == 0 || offset <= latency + 1; offset += 4) begin
    if (trials > 0) begin
      session_open(0, iss);
      iss += 32'h0100_0000;
      drain(100);
    end
    trials++;
    if (trials > 16) begin
      tb_error($sformatf("the abort command took %0d edges, the sweep gives up", latency));
      break;
    end
    read_counter(0, CNT_ARMS, arms_before);
    read_counter(0, CNT_ABORTS, aborts_before);
    abort_with_arms(offset, 4, 0, arms, follow, first, answer);
    read_counter(0, CNT_ARMS, arms_after);
    read_counter(0, CNT_ABORTS, aborts_after);
    latency = int'(answer - first);

    resets = 0;
    refused = 1'b0;
    line = "";
    foreach (arms[k]) begin
      bit [3:0] code;
      int at;
      code = final_code(arms[k]);
      at = int'(arms[k].accepted_edge - first);
      line = {line, $sformatf(" %0d:%0d", at, code)};
      if (arm_beats[arms[k].order_id] != 1)
        tb_error($sformatf("ARM %0d (order %0d) got %0d status beats", at, arms[k].order_id, arm_beats[arms[k].order_id]));
      if (code == MST_ST_SESS_RESET) begin
        resets++;
        center = at;
        if (refused) tb_error($sformatf("ARM %0d ended SESSION_RESET after an earlier ARM was refused", at));
      end else if (code == MST_ST_REJ_SESSION) refused = 1'b1;
      else tb_error($sformatf("ARM %0d ended with status %0d during the session's reset", at, code));
      if (arms[k].accepted_edge + 1 < first && code != MST_ST_SESS_RESET)
        tb_error($sformatf("ARM %0d was checked before the abort could be taken, status %0d", at, code));
      if (arms[k].accepted_edge >= answer && code != MST_ST_REJ_SESSION)
        tb_error($sformatf("ARM %0d came after the abort was answered, status %0d", at, code));
    end

    // an ARM ended at its check counts as an abort and never as an arm
    at_check = resets - int'(arms_after - arms_before);
    $display("reset sweep: write taken from edge %0d, answered %0d edges later, ARM edge:status%s, %0d arms and %0d aborts",
             first, latency, line, arms_after - arms_before, aborts_after - aborts_before);
    if (INSTR_EN != 0) begin
      if (aborts_after - aborts_before != resets)
        tb_error($sformatf("%0d aborts counted for %0d SESSION_RESET statuses", aborts_after - aborts_before, resets));
      if (at_check < 0) tb_error($sformatf("%0d arms counted for %0d orders", arms_after - arms_before, resets));
      else at_check_total += at_check;
    end
    event_collect();
  end
  $display("measured: %0d ARMs ended SESSION_RESET at their check, the last on edge %0d of the sweep", at_check_total,
           center);
  if (INSTR_EN != 0 && at_check_total == 0) tb_error("no ARM of the sweep was ended SESSION_RESET at its check");

  // the tag taken again right after the check, around the edge found above
  follows_freed = 0;
  follows_sent = 0;
  for (int gap = 2; gap <= 3; gap++)
    for (int d = center - 1; d <= center + 1; d++) begin
      bit [3:0] code, follow_code;
      session_open(0, iss);
      iss += 32'h0100_0000;
      drain(100);
      read_counter(0, CNT_ARMS, arms_before);
      abort_with_arms(d, 1, gap, arms, follow, first, answer);
      read_counter(0, CNT_ARMS, arms_after);
      code = final_code(arms[0]);
      follow_code = final_code(follow);
      $display("reset follow: ARM on edge %0d status %0d, %0d arms counted, ARM of session 1 on edge %0d status %0d",
               arms[0].accepted_edge - first, code, arms_after - arms_before, follow.accepted_edge - first, follow_code);
      if (follow_code == MST_ST_SENT) follows_sent++;
      if (INSTR_EN != 0 && code == MST_ST_SESS_RESET && arms_after == arms_before) begin
        follows_freed++;
        if (follow_code != MST_ST_SENT)
          tb_error($sformatf("ARM of session 1, %0d edges after an ARM ended at its check on the same tag, status %0d", gap,
                             follow_code));
      end
      event_collect();
    end
  $display("measured: %0d orders of session 1 sent, %0d on a tag freed by a check that the reset ended", follows_sent,
           follows_freed);
  if (INSTR_EN != 0 && follows_freed == 0) tb_error("no ARM followed one that its check ended SESSION_RESET");

  // exactly one record of every ARM, against the model
  drain(200);
  event_collect();
  axil.read_ok(INS_RECORD_DROPS, record_drops);
  axil.read_ok(REG_DMA_EVENT_DROPS, dma_drops);
  axil.read_ok(INS_CONTEXT_LOSSES, context_losses);
  dma_drops -= dma_drops_before;
  $display("measured: %0d order records dropped, %0d event records dropped by the DMA, %0d order contexts overwritten",
           record_drops, dma_drops, context_losses);
  if (record_drops != 0 || dma_drops != 0)
    tb_error($sformatf("%0d order records dropped by the instrumentation, %0d event records by the DMA", record_drops,
                       dma_drops));
  foreach (events_got[i]) begin
    event_record_t got;
    string d;
    got = events_got[i];
    if (got.kind != EVENT_ORDER) continue;
    if (!records.exists(got.index)) records[got.index] = 0;
    records[got.index]++;
    if (records[got.index] > 1) tb_error($sformatf("order %0d has %0d order records", got.index, records[got.index]));
    else if (!sb.instr.records.exists(got.index))
      tb_error($sformatf("order record for order %0d, which the model does not know", got.index));
    else begin
      d = event_record_diff(model_order_record(got.index), got);
      if (d != "")
        tb_error($sformatf({"order record of order %0d (status %0d on the port):%s, the record reads session %0d",
                            " status %0d template %0d arm %0d first %0d last %0d"}, got.index, port_code(got.index), d,
                           got.session, got.status, got.tmpl, got.arm_time, got.first_time, got.last_time));
    end
  end
  for (int id = 0; id < sb.next_order_id; id++) begin
    if (!sb.instr.records.exists(id)) tb_error($sformatf("the model has no record of order %0d", id));
    if (INSTR_EN != 0 && !records.exists(id))
      tb_error($sformatf("no order record for order %0d, status %0d on the port", id, port_code(id)));
  end
  if (INSTR_EN == 0 && records.size() != 0)
    tb_error($sformatf("%0d order records without instrumentation", records.size()));
  $display("measured: %0d ARMs, %0d order records", sb.next_order_id, records.size());
endtask

// COUNTER READS AGAINST THE ORDER EVENT QUEUE

// Register reads of the counter region, from the edge that took the address to the edge that
// raised the response. A read starts on the edge after both its address and the previous
// response were taken.
typedef struct {
  bit [19:0] addr;
  longint    start_edge;
  longint    valid_edge;
  bit [31:0] data;
} counter_read_t;

bit            counter_watch;
counter_read_t counter_reads[$];
counter_read_t counter_open;
bit            counter_open_valid;
longint        counter_last_answer = -1;

always @(posedge clk)
  if (counter_watch) begin
    if (counter_open_valid && counter_open.valid_edge < 0 && axil_rvalid === 1'b1) begin
      counter_open.valid_edge = edge_count - 1;
      counter_open.data = axil_rdata;
    end
    if (axil_rvalid === 1'b1 && axil_rready === 1'b1) begin
      if (counter_open_valid) counter_reads.push_back(counter_open);
      counter_open_valid = 1'b0;
      counter_last_answer = edge_count;
    end
    if (axil_arvalid === 1'b1 && axil_arready === 1'b1) begin
      counter_open.addr = axil_araddr;
      counter_open.start_edge = ((edge_count > counter_last_answer) ? edge_count : counter_last_answer) + 1;
      counter_open.valid_edge = -1;
      counter_open_valid = axil_araddr[19:16] == INS_COUNTERS[19:16];
    end
  end

bit counter_reads_on;
bit counter_reads_held;   // the loop gives the bus to another access of the test

// Low words of every counter of sessions 0 and 1 in turn, with a high word and the cycle counter
// between them, until counter_reads_on falls
task automatic counter_read_loop(output int reads);
  bit [31:0] value;
  int k;
  reads = 0;
  k = 0;
  while (counter_reads_on) begin
    int s, index;
    while (counter_reads_held) @(negedge clk);
    s = k % 2;
    index = (k / 2) % COUNTERS;
    axil.read_ok(INS_COUNTERS + 20'(s * 64 + index * 8), value);
    if (k % 7 == 3) axil.read_ok(INS_COUNTERS + 20'(s * 64 + index * 8 + 4), value);
    if (k % 11 == 5) axil.read_ok(INS_CYCLE_LO, value);
    k++;
    reads++;
  end
endtask

// Every read against the latency of the interface, and the low words of each counter rising
// towards the model's final count
task automatic counter_read_check(string name);
  longint last[int];
  int low_words, worst, others, spread[7];
  low_words = 0;
  others = 0;
  worst = 0;
  foreach (counter_reads[i]) begin
    counter_read_t r;
    int latency, slot;
    r = counter_reads[i];
    latency = int'(r.valid_edge - r.start_edge);
    slot = int'(r.addr[15:0]);
    if (slot < 16'h1000 && slot[2:0] == 3'd0 && slot[5:3] < COUNTERS) begin
      low_words++;
      if (latency >= 0 && latency <= 6) spread[latency]++;
      if (latency > worst) worst = latency;
      if (latency < 4 || latency > 6)
        tb_error($sformatf("%s: low-word read of %05h answered %0d edges after its start on edge %0d, 4 to 6 expected", name,
                           r.addr, latency, r.start_edge));
      if (last.exists(slot) && r.data < last[slot])
        tb_error($sformatf("%s: counter at %05h went back from %0d to %0d", name, r.addr, last[slot], r.data));
      if (INSTR_EN != 0 && r.data > sb.instr.counters[slot / 64][slot % 64 / 8])
        tb_error($sformatf("%s: counter at %05h read %0d, above the model's final %0d", name, r.addr, r.data,
                           sb.instr.counters[slot / 64][slot % 64 / 8]));
      last[slot] = r.data;
    end else begin
      others++;
      if (latency != 2)
        tb_error($sformatf("%s: read of %05h answered %0d edges after its start on edge %0d, 2 expected", name, r.addr,
                           latency, r.start_edge));
    end
  end
  $display("%s: %0d low-word reads answered within %0d edges (%0d in 4, %0d in 5, %0d in 6), %0d other counter region reads",
           name, low_words, worst, spread[4], spread[5], spread[6], others);
  if (low_words < 150) tb_error($sformatf("%s: only %0d low-word reads", name, low_words));
endtask

// Trace entries of the stopped buffer, oldest first
task automatic trace_entries(output trace_event_t entries[$]);
  bit [31:0] write_index, fill, word;
  entries = {};
  axil.read_ok(TRC_WRITE_INDEX, write_index);
  axil.read_ok(TRC_FILL, fill);
  axil.write_ok(TRC_READ_INDEX, (write_index - fill) & (TRACE_DEPTH - 1));
  for (int i = 0; i < fill; i++) begin
    bit [127:0] entry;
    for (int w = 0; w < 4; w++) begin
      axil.read_ok(TRC_DATA0 + 20'(4 * w), word);
      entry[32*w+:32] = word;
    end
    entries.push_back(entry_event(entry));
  end
endtask

// The order events of the buffer leave one queue one a cycle, so their stamps rise from entry to
// entry, an order's events come as arm, commit and final, and an event decided two or more edges
// before another is ahead of it. The SESSION_RESET finals of one host abort enter on one edge, so
// they follow each other in tag order with no other order event between them.
task automatic queue_order_check(string name, trace_event_t entries[$], int bursts, int cut_session);
  trace_event_t model[$], matched[$];
  bit used[$];
  int rank[int];
  longint previous;
  int order_events, out_of_order, run, runs;
  bit [1:0] last_tag;
  model_events(model);
  foreach (model[k]) used.push_back(1'b0);
  previous = -1;
  order_events = 0;
  out_of_order = 0;
  run = 0;
  runs = 0;
  foreach (entries[i]) begin
    trace_event_t e;
    int found;
    bit cut;
    e = entries[i];
    if (e.kind > TRC_REJECT) continue;
    order_events++;
    if (previous >= 0 && e.at <= previous)
      tb_error($sformatf("%s: order event %s stamped on or before the one ahead of it (%0d)", name, event_text(e), previous));
    previous = e.at;

    // four finals of one reset in a row, by tag
    cut = e.kind == TRC_ABORT && e.status == MST_ST_SESS_RESET && e.session == cut_session;
    if (cut && run > 0 && e.tag <= last_tag)
      tb_error($sformatf("%s: SESSION_RESET of tag %0d entered after tag %0d", name, e.tag, last_tag));
    if (!cut && run > 0 && run < 4)
      tb_error($sformatf("%s: %s between the SESSION_RESET finals of one reset", name, event_text(e)));
    if (cut) begin
      run++;
      last_tag = e.tag;
      if (run == 4) begin
        runs++;
        run = 0;
      end
    end

    found = -1;
    foreach (model[k])
      if (found < 0 && !used[k] && model[k].kind == e.kind && model[k].session == e.session && model[k].tag == e.tag &&
          model[k].order_id == e.order_id && model[k].status == e.status)
        found = k;
    if (found < 0) begin
      tb_error($sformatf("%s: order event entry %s is no model event", name, event_text(e)));
      continue;
    end
    used[found] = 1'b1;

    // arm, then commit, then the final event of one order
    if (!rank.exists(e.order_id)) rank[e.order_id] = -1;
    begin
      int r;
      r = (e.kind == TRC_ARM) ? 0 : (e.kind == TRC_COMMIT) ? 1 : 2;
      if (r <= rank[e.order_id])
        tb_error($sformatf("%s: entry %s after an event of the same order that must follow it", name, event_text(e)));
      rank[e.order_id] = r;
    end

    // decided two or more edges after an event behind it
    foreach (matched[m])
      if (matched[m].at >= model[found].at + 2 && out_of_order++ < 10)
        tb_error($sformatf("%s: %s (decided on %0d) is ahead of %s (decided on %0d)", name, event_text(matched[m]),
                           matched[m].at, event_text(e), model[found].at));
    matched.push_back(model[found]);
  end
  if (runs != bursts || run != 0)
    tb_error($sformatf("%s: %0d runs of four SESSION_RESET finals and %0d left over, %0d runs expected", name, runs, run,
                       bursts));
  $display("%s: %0d order event entries in queue order, %0d resets of four orders", name, order_events, runs);
endtask

// Each order record of the ring exactly once and equal to the model's. Records made faster than
// the ring writes them may be dropped by the instrumentation, and each such loss must be counted.
// The DMA may drop none while the ring has room.
task automatic ring_record_once_check(string name, bit [31:0] ring_drops_before, int ring_log2);
  bit [31:0] produced, record_drops, ring_drops;
  int records[int];
  int missing;
  drain(200);
  axil.read_ok(REG_EVENT_PROD, produced);
  axil.read_ok(INS_RECORD_DROPS, record_drops);
  axil.read_ok(REG_DMA_EVENT_DROPS, ring_drops);
  if (produced > (1 << ring_log2)) tb_error($sformatf("%s: event ring wrapped (%0d records)", name, produced));
  if (ring_drops != ring_drops_before)
    tb_error($sformatf("%s: the DMA dropped %0d records with room in the ring", name, ring_drops - ring_drops_before));
  for (int i = 0; i < produced && i < (1 << ring_log2); i++) begin
    longint unsigned at;
    int id;
    order_record_t r;
    at = EVENT_RING_BASE + 32 * i;
    if (host_mem.peek(at) != ORDER_RECORD) continue;
    id = int'(mem_le(at + 4, 2));
    if (!records.exists(id)) records[id] = 0;
    records[id]++;
    if (records[id] > 1) begin
      tb_error($sformatf("%s: order %0d has %0d records", name, id, records[id]));
      continue;
    end
    if (!sb.instr.records.exists(id)) begin
      tb_error($sformatf("%s: record %0d is for order %0d, which the model does not know", name, i, id));
      continue;
    end
    r = sb.instr.records[id];
    if (host_mem.peek(at + 1) != r.session || host_mem.peek(at + 2) != r.status || host_mem.peek(at + 3) != r.tmpl ||
        mem_le(at + 8, 8) != r.arm_ts || mem_le(at + 16, 8) != r.first_ts || mem_le(at + 24, 8) != r.last_ts)
      tb_error($sformatf({"%s: order %0d record session %0d status %0d template %0d arm %0d first %0d last %0d, model",
                          " %0d %0d %0d %0d %0d %0d"}, name, id, host_mem.peek(at + 1), host_mem.peek(at + 2),
                         host_mem.peek(at + 3), mem_le(at + 8, 8), mem_le(at + 16, 8), mem_le(at + 24, 8), r.session,
                         r.status, r.tmpl, r.arm_ts, r.first_ts, r.last_ts));
  end
  missing = 0;
  if (INSTR_EN != 0)
    for (int id = 0; id < sb.next_order_id; id++) if (!records.exists(id)) missing++;
  if (missing != record_drops)
    tb_error($sformatf("%s: %0d ARMs have no order record, %0d records counted as dropped", name, missing, record_drops));
  $display("%s: %0d order records for %0d ARMs, %0d dropped and counted", name, records.size(), sb.next_order_id,
           record_drops);
endtask

// One ARM every 'spacing' edges on the four tags in turn, each sent once the status of the tag's
// last order has been seen, as a strategy does: with its commit on both sessions, with an abort,
// with commit and abort, on a closed session and on an invalid template
task automatic spaced_orders(int count, int spacing, int tmpl);
  mst_strat_beat b;
  longint at;
  at = edge_count + 4;
  for (int k = 0; k < count; k++) begin
    bit [1:0] tag;
    tag = 2'(k % 4);
    while (sb.open_order[tag] != null || tag_in_driver(tag)) @(negedge clk);
    if (at <= edge_count) at = edge_count + 1;
    case (k % 6)
      0: b = arm(tag, 0, tmpl, at, 1'b1);
      1: b = beat(MST_OP_ARM, tag, k % 2, tmpl, 0, 64'd0, 1'b0, 1'b1, at);
      2: b = arm(tag, 1, tmpl, at, 1'b1);
      3: b = beat(MST_OP_ARM, tag, 0, tmpl, 0, 64'd0, 1'b1, 1'b1, at);
      4: b = arm(tag, 9, tmpl, at, 1'b1);
      default: b = arm(tag, k % 2, 7, at, 1'b1);
    endcase
    at += spacing;
  end
  wait_beat(b);
endtask

// Order events come while the host reads the counters back to back, first one ARM per minimum
// frame time, then in bursts of four conservative orders of session 1 that one host abort cuts on
// one edge. Every read must be answered within the interface's bound, every order event must be in
// the trace buffer once and in queue order, and every ARM must have exactly one order record equal
// to the model's, with its arm time.
task automatic test_counter_read_events();
  localparam int ORDERS = 180;
  localparam int SPACING = 11;
  localparam int BURSTS = 5;
  localparam int TMPL_BARE = 6;
  localparam int RING_LOG2 = 9;
  trace_cfg_t c;
  trace_event_t entries[$];
  mst_strat_beat b;
  longint cut_from, answer;
  int reads;
  bit [31:0] ring_drops_before, iss;
  setup_sessions(2, 1'b1, 32'h5c00_0000, 1'b0, 64'b10);
  for (int s = 0; s < 2; s++) template_must_load(s, TMPL_BARE, order_template(24));
  axil.write_ok(REG_EVENT_BASE_LO, EVENT_RING_BASE[31:0]);
  axil.write_ok(REG_EVENT_BASE_HI, EVENT_RING_BASE[63:32]);
  axil.write_ok(REG_EVENT_SIZE, RING_LOG2);
  axil.write_ok(REG_DMA_CONTROL, DMA_EVENT_RING);
  axil.read_ok(REG_DMA_EVENT_DROPS, ring_drops_before);
  c = trace_config(4000, 5'b00001);
  c.mask = 16'h1 << TRC_LATE_MISS;
  trace_start(c);
  for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));

  counter_watch = 1'b1;
  counter_reads_on = 1'b1;
  iss = 32'h5e00_0000;
  fork
    counter_read_loop(reads);
    begin
      spaced_orders(ORDERS, SPACING, TMPL_BARE);
      drain(200);

      // four orders of the conservative session wait for their commits and are cut together
      for (int burst = 0; burst < BURSTS; burst++) begin
        for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
        for (int tag = 0; tag < 4; tag++) b = arm(2'(tag), 1, TMPL_BARE, edge_count + 3 + tag);
        wait_beat(b);
        wait_edges(4);
        counter_reads_held = 1'b1;
        reset_by_abort(1, cut_from, answer);
        counter_reads_held = 1'b0;
        for (int tag = 0; tag < 4; tag++) wait_tag_free(2'(tag));
        drain(100);
        counter_reads_held = 1'b1;
        session_open(1, iss);
        counter_reads_held = 1'b0;
        iss += 32'h0100_0000;
      end
      counter_reads_on = 1'b0;
    end
  join
  counter_watch = 1'b0;
  if (sb.outcome_count[MST_ST_SESS_RESET] != 4 * BURSTS)
    tb_error($sformatf("%0d SESSION_RESET statuses, %0d expected", sb.outcome_count[MST_ST_SESS_RESET], 4 * BURSTS));

  // trigger and the rest of the buffer
  missed_order(2'd2, 0);
  order_stream(0, TMPL_MIN, 30, 14);
  trace_wait_done(40000);
  flood_trace_check("counter reads");
  trace_entries(entries);
  queue_order_check("counter reads", entries, BURSTS, 1);
  counter_read_check("counter reads");
  ring_record_once_check("counter reads", ring_drops_before, RING_LOG2);
  check_counters(2, "end of test");
endtask

// DISPATCH
task automatic run_instr(input string name, output bit found);
  found = 1'b1;
  case (name)
    "instr_counters":   fork test_instr_counters(); join
    "instr_timestamps": fork test_instr_timestamps(); join
    "instr_registers":  fork test_instr_registers(); join
    "trace_triggers":   fork test_trace_triggers(); join
    "trace_wrap":       fork test_trace_wrap(); join
    "lane4_deadline":   fork test_lane4_deadline(); join
    "stale_persist":    fork test_stale_persist(); join
    "release_lookup":   fork test_release_lookup(); join
    "delack_abort":     fork test_delack_abort(); join
    "host_blocks":      fork test_host_blocks(); join
    "reset_arm_record": fork test_reset_arm_record(); join
    "counter_read_events": fork test_counter_read_events(); join
    default:            found = 1'b0;
  endcase
endtask
