// RESET ALONE IN MID-TRAFFIC

// Checks the outputs that must be quiet while the engine is held in reset, from the first edge
// of the engine's reset
task automatic check_quiet_in_reset(int edges);
  @(posedge clk iff engine_rst === 1'b1);
  repeat (edges) begin
    @(negedge clk);
    if (strat_ready !== 1'b0) tb_error($sformatf("s_strat_ready is not low in reset"));
    if (status_valid !== 1'b0) tb_error($sformatf("m_strat_status_valid is not low in reset"));
    if (mii_tx_ctrl !== 8'hff || mii_tx_data !== {8{MST_MII_IDLE}}) tb_error($sformatf("transmit bus not idle in reset"));
    if (axil_awready !== 1'b0 || axil_wready !== 1'b0 || axil_arready !== 1'b0 || axil_bvalid !== 1'b0 ||
        axil_rvalid !== 1'b0)
      tb_error($sformatf("register port active in reset"));
  end
endtask

task automatic test_reset_core();
  mst_strat_beat last, first_beat;
  mst_wire_frame w;
  bit [31:0] id;
  bit [1:0] resp;
  setup_sessions(2, 1'b1, 32'h8000_0000, 1'b0);
  for (int k = 0; k < 8; k++) send_order(2'(k % 4), k % 2, TMPL_BIN_BAL, last);

  // reset three words into a frame
  pcs.tx_starts.delete();
  wait_start(w);
  wait_edges(3 - RESET_LAG);
  rst <= 1'b1;
  check_quiet_in_reset(8);
  @(posedge clk);
  rst <= 1'b0;
  reset_lag();
  forget_engine_state();

  // strategy beat and register read on the first edge after reset
  first_beat = arm(2'd0, 0, TMPL_BIN, edge_count + 2);
  axil.read(REG_ID, id, resp);
  if (resp !== MST_RESP_OKAY) tb_error($sformatf("register read on the first edge after reset answered %b", resp));
  wait_beat(first_beat);
  if (first_beat.accepted_edge != first_beat.at_edge)
    tb_error($sformatf("first beat after reset accepted on edge %0d, offered on %0d", first_beat.accepted_edge, first_beat.at_edge));

  // the engine must come back to full service
  setup_sessions(2, 1'b1, 32'h8100_0000, 1'b0);
  for (int k = 0; k < 8; k++) begin
    wait_tag_free(2'(k % 4));
    send_order(2'(k % 4), k % 2, TMPL_BIN_BAL, last);
  end
  check_streams = 1'b0;
endtask

task automatic event_ring_setup();
  axil.write_ok(REG_EVENT_BASE_LO, 32'h0010_0000);
  axil.write_ok(REG_EVENT_BASE_HI, 32'd0);
  axil.write_ok(REG_EVENT_SIZE, 32'd8);
  axil.write_ok(REG_DMA_CONTROL, 32'd4);
endtask

// The DMA, the isolation stage and the AXI link are reset alone while order records stream to
// the event ring.
task automatic test_reset_bus();
  mst_strat_beat last;
  bit [31:0] id, produced, control;
  bit [1:0] resp;
  int sent;
  longint first;
  setup_sessions(2, 1'b1, 32'h8200_0000, 1'b0);
  event_ring_setup();
  host_mem.ready_percent = 70;
  sent = sb.order_frames;

  // orders keep coming while the link is reset
  fork
    begin
      for (int k = 0; k < 12; k++) begin
        wait_tag_free(2'(k % 4));
        send_order(2'(k % 4), k % 2, TMPL_BIN_BAL, last);
      end
    end
    begin
      wait_edges(60);
      @(posedge clk);
      rst_bus <= 1'b1;
      @(posedge clk iff engine_rst_bus === 1'b1);
      @(negedge clk);
      first = edge_count;
      repeat (8) begin
        if (axi_awvalid !== 1'b0 || axi_arvalid !== 1'b0 || axi_wvalid !== 1'b0 || axi_rready !== 1'b0 ||
            axi_bready !== 1'b0)
          tb_error($sformatf("AXI link active while the DMA and the isolation stage are in reset"));
        @(negedge clk);
      end
      rst_bus <= 1'b0;
      $display("bus reset high on edges %0d to %0d", first, edge_count + RESET_LAG);
      reset_lag();
      axil.read(REG_ID, id, resp);
      if (resp !== MST_RESP_OKAY || id != ID_VALUE) tb_error($sformatf("register read after the bus reset answered %b", resp));

      // the bus reset returned the ring registers to their reset values
      axil.read_ok(REG_DMA_CONTROL, control);
      if (control != 0) tb_error($sformatf("DMA control reads %08h after the bus reset", control));
      axil.read_ok(REG_EVENT_PROD, produced);
      if (produced != 0) tb_error($sformatf("event producer index %0d after the bus reset", produced));
      event_ring_setup();
    end
  join
  drain();
  if (sb.order_frames != sent + 12) tb_error($sformatf("%0d orders sent across the bus reset, 12 expected", sb.order_frames - sent));

  // records of orders after the ring was programmed again
  sent = sb.order_frames;
  for (int k = 0; k < 2; k++) begin
    wait_tag_free(2'(k));
    send_order(2'(k), k, TMPL_BIN_BAL, last);
  end
  drain();
  axil.read_ok(REG_EVENT_PROD, produced);
  $display("event ring producer index %0d after the bus reset", produced);
  if (sb.order_frames != sent + 2) tb_error($sformatf("%0d orders sent after the bus reset, 2 expected", sb.order_frames - sent));
  if (INSTR_EN != 0 && produced == 0) tb_error($sformatf("no order record reached the event ring"));
endtask

// REGISTER PORT ACROSS RST AND RST_BUS

localparam int PORT_RESET_EDGES = 6;    // edges on which a case's reset is high
localparam int PORT_SWEEP_LIMIT = 12;   // reset offsets tried after a handshake

typedef enum int {
  PORT_ADDRESS,         // AR, or AW alone, taken
  PORT_DATA,            // W alone taken
  PORT_BOTH,            // AW and W taken
  PORT_WAITING,         // response valid and not taken when the reset rises, taken in the reset
  PORT_WAITING_AFTER,   // the same, taken after the reset
  PORT_FIRST_EDGE       // offered in the reset and taken on the first edge after it
} port_phase_t;

int port_cases;
int port_met;
int port_ended;
int port_held;
int port_first_edge;
int port_unreached;

function automatic string port_phase_name(port_phase_t phase, int offset);
  case (phase)
    PORT_ADDRESS:       return $sformatf("address taken, reset %0d edges later", offset);
    PORT_DATA:          return $sformatf("data alone taken, reset %0d edges later", offset);
    PORT_BOTH:          return $sformatf("address and data taken, reset %0d edges later", offset);
    PORT_WAITING:       return "response waiting, taken in the reset";
    PORT_WAITING_AFTER: return "response waiting, taken after the reset";
    default:            return "offered in the reset, taken on the first edge after it";
  endcase
endfunction

task automatic port_reset_set(bit bus, bit value);
  if (bus) rst_bus <= value;
  else rst <= value;
endtask

task automatic port_offer(bit write, bit [19:0] addr, bit [31:0] data, bit address, bit with_data);
  if (!write) axil.offer_ar(addr);
  else begin
    if (address) axil.offer_aw(addr);
    if (with_data) axil.offer_w(data);
  end
endtask

// Edge on which the last of the offered channels is taken, or -1. Called between edges, it
// returns between edges as well, before that edge, so that a reset port raised at once puts the
// engine's reset on the edge after the handshake.
task automatic port_wait_taken(bit write, bit address, bit with_data, output longint at, input int limit = 16);
  bit aw, w, ar;
  aw = !(write && address);
  w = !(write && with_data);
  ar = write;
  at = -1;
  repeat (limit) begin
    #0.2;
    if (axil_awvalid === 1'b1 && axil_awready === 1'b1) aw = 1'b1;
    if (axil_wvalid === 1'b1 && axil_wready === 1'b1) w = 1'b1;
    if (axil_arvalid === 1'b1 && axil_arready === 1'b1) ar = 1'b1;
    if (aw && w && ar) begin
      at = edge_count;
      return;
    end
    @(negedge clk);
  end
endtask

// Waits until the port owes nothing, and reports a lost response
task automatic port_settle(string what);
  repeat (64) begin
    @(negedge clk);
    if (port_model.open_count() == 0) break;
  end
  wait_edges(4);
  port_model_report(what);
  if (port_model.open_count() != 0 || axil.offered_aw || axil.offered_w || axil.offered_ar) begin
    tb_error($sformatf("%s: %0d accesses taken by the port got no response, and %0d channels are still offered", what,
                       port_model.open_count(), axil.offered_aw + axil.offered_w + axil.offered_ar));
    port_recover();
  end
endtask

// Both resets together clear the port and the master, so the next case starts clean after a
// lost response
task automatic port_recover();
  @(posedge clk);
  rst <= 1'b1;
  rst_bus <= 1'b1;
  wait_edges(4);
  rst <= 1'b0;
  rst_bus <= 1'b0;
  reset_lag();
  forget_engine_state();
  wait_edges(4);
  port_model_report("recovery");
endtask

// One access with rst or rst_bus placed on one of its phases. 'reached' is 0 when the phase was
// not found, because the response was already valid at the reset or the port took no W alone.
task automatic port_reset_case(bit bus, bit write, port_phase_t phase, int offset, bit [19:0] addr, bit [31:0] data,
                               output mst_reg_access seen, output bit reached);
  longint taken, first_reset, fall;
  int first_new;
  bit address, with_data, waiting;
  string what;
  what = $sformatf("%s, %s of %05h, %s", bus ? "rst_bus" : "rst", write ? "write" : "read", addr,
                   port_phase_name(phase, offset));
  address = !(write && phase == PORT_DATA);
  with_data = !(write && phase == PORT_ADDRESS);
  waiting = phase == PORT_WAITING || phase == PORT_WAITING_AFTER;
  seen = null;
  reached = 1'b0;
  port_cases++;
  first_reset = -1;
  fall = -1;
  @(negedge clk);
  first_new = port_model.finished.size();
  axil.take_responses(!waiting);

  // Edges count as the register port model numbers them, which is edge_count between an edge and
  // the next one. A port raised there is sampled on the next edge, and the engine's reset follows
  // RESET_LAG edges later.
  if (phase == PORT_FIRST_EDGE) begin
    @(negedge clk);
    port_reset_set(bus, 1'b1);
    first_reset = edge_count + RESET_LAG;
    repeat (PORT_RESET_EDGES) @(negedge clk);
    port_reset_set(bus, 1'b0);
    fall = edge_count + RESET_LAG;
    repeat (RESET_LAG) @(negedge clk);
    if (!bus) forget_engine_state();
    axil.take_responses(1'b1);
    port_offer(write, addr, data, 1'b1, 1'b1);
    port_wait_taken(write, 1'b1, 1'b1, taken);
    if (taken != fall)
      tb_error($sformatf("%s: taken on edge %0d, the first edge after the reset is %0d", what, taken, fall));
    else port_first_edge++;
  end else begin
    port_offer(write, addr, data, address, with_data);
    port_wait_taken(write, address, with_data, taken);
    if (taken < 0) begin
      $display("%s: the port took no W without its AW, so this phase does not exist", what);
      port_unreached++;
      @(negedge clk);
      port_offer(write, addr, data, 1'b1, 1'b0);
      port_settle(what);
      return;
    end

    // the engine's reset first 'offset' edges after the handshake, or on the edge after the one
    // on which the response is first seen valid
    if (waiting) begin
      do @(negedge clk); while ((write ? axil_bvalid : axil_rvalid) !== 1'b1 && edge_count < taken + 64);
    end else repeat (offset - 1) @(negedge clk);
    port_reset_set(bus, 1'b1);
    first_reset = edge_count + RESET_LAG;
    repeat (RESET_LAG) @(negedge clk);

    // the missing part of a write waits in rst, and rst_bus resets the master with the engine
    if (!bus && write && (phase == PORT_ADDRESS || phase == PORT_DATA)) port_offer(1'b1, addr, data, !address, !with_data);
    @(negedge clk);
    if (!bus && phase == PORT_WAITING) axil.take_responses(1'b1);
    repeat (PORT_RESET_EDGES - 1 - RESET_LAG) @(negedge clk);
    port_reset_set(bus, 1'b0);
    fall = edge_count + RESET_LAG;
    repeat (RESET_LAG) @(negedge clk);
    if (!bus) forget_engine_state();
    axil.take_responses(1'b1);
  end
  port_settle(what);

  // the model's view of the case's access
  if (port_model.finished.size() > first_new) seen = port_model.finished[first_new];
  if (seen == null) begin
    tb_error($sformatf("%s: the model saw no access", what));
    return;
  end
  if (!seen.predicted && seen.answer_edge >= 0) tb_error($sformatf("%s: the model could not predict the response", what));
  $display("%s: taken on edges %0d and %0d, reset on edges %0d to %0d, started on %0d, response valid from %0d, %s", what,
           seen.address_edge, seen.data_edge, first_reset, fall - 1, seen.start_edge, seen.valid_edge,
           seen.ended_edge >= 0 ? $sformatf("ended on %0d", seen.ended_edge) :
           $sformatf("answered %b with %08h on %0d", seen.seen_resp, seen.seen_rdata, seen.answer_edge));

  case (phase)
    PORT_FIRST_EDGE: begin
      reached = seen.ended_edge < 0 && seen.met_edge < 0;
      if (!reached) tb_error($sformatf("%s: the access met the reset", what));
    end
    PORT_WAITING, PORT_WAITING_AFTER: begin
      reached = seen.valid_edge >= 0 && seen.valid_edge < first_reset;
      if (!reached) tb_error($sformatf("%s: no response was valid when the reset rose", what));
      else if (bus && seen.ended_edge != first_reset) tb_error($sformatf("%s: the waiting response was not ended", what));
      else if (!bus && (seen.met_edge >= 0 || seen.answer_edge < 0))
        tb_error($sformatf("%s: the waiting response was not kept", what));
      else if (!bus) port_held++;
      else port_ended++;
    end
    default: begin
      // a response valid before the reset makes this the waiting phase
      reached = seen.valid_edge < 0 || seen.valid_edge >= first_reset;
      if (bus && seen.valid_edge < 0) reached = seen.ended_edge == first_reset;
      if (reached && bus) port_ended++;
      if (reached && !bus) begin
        if (seen.met_edge != first_reset) tb_error($sformatf("%s: rst did not meet the access", what));
        else if (seen.answer_edge >= 0) port_met++;
      end
      if (!reached && write && phase != PORT_BOTH)
        tb_error($sformatf("%s: a response was valid before the whole write was taken", what));
      if (!bus && phase == PORT_ADDRESS && write && seen.data_edge != fall)
        tb_error($sformatf("%s: W taken on edge %0d, the first edge after rst is %0d", what, seen.data_edge, fall));
      if (!bus && phase == PORT_DATA && seen.address_edge != fall)
        tb_error($sformatf("%s: AW taken on edge %0d, the first edge after rst is %0d", what, seen.address_edge, fall));
    end
  endcase
endtask

// Read-back after a case, judged by the model, and no write that got SLVERR or was ended by
// rst_bus before it started shows in the register
task automatic port_read_back(bit [19:0] addr, mst_reg_access seen, bit [31:0] setup, bit [31:0] data, string what);
  bit [31:0] value;
  bit [1:0] resp;
  axil.read(addr, value, resp);
  port_model_report({what, ", read-back"});
  if (seen == null || !seen.write || value == setup || value != data) return;
  if (seen.ended_edge < 0 && seen.seen_resp == MST_RESP_SLVERR)
    tb_error($sformatf("%s: the write answered SLVERR changed register %05h to %08h", what, addr, value));
  if (seen.ended_edge >= 0 && !seen.carried_out)
    tb_error($sformatf("%s: the write ended by rst_bus before it started changed register %05h", what, addr));
endtask

task automatic port_register_cases(bit bus, string region, bit [19:0] addr, bit [31:0] setup, bit [31:0] data);
  mst_reg_access seen;
  bit reached;
  string what;
  bit [1:0] resp;
  port_phase_t phases[$];
  what = $sformatf("%s, %s region", bus ? "rst_bus" : "rst", region);

  // writes with the reset on each part, then on every edge up to the response
  phases = {PORT_ADDRESS, PORT_DATA, PORT_WAITING, PORT_WAITING_AFTER, PORT_FIRST_EDGE};
  foreach (phases[k]) begin
    if (bus && phases[k] == PORT_WAITING_AFTER) continue;
    axil.write(addr, setup, resp);
    port_reset_case(bus, 1'b1, phases[k], 1, addr, data, seen, reached);
    port_read_back(addr, seen, setup, data, what);
  end
  for (int offset = 1; offset <= PORT_SWEEP_LIMIT; offset++) begin
    axil.write(addr, setup, resp);
    port_reset_case(bus, 1'b1, PORT_BOTH, offset, addr, data, seen, reached);
    port_read_back(addr, seen, setup, data, what);
    if (!reached) break;
    if (offset == PORT_SWEEP_LIMIT) tb_error($sformatf("%s: write still unanswered %0d edges after it was taken", what, offset));
  end

  // reads
  phases = {PORT_WAITING, PORT_WAITING_AFTER, PORT_FIRST_EDGE};
  foreach (phases[k]) begin
    if (bus && phases[k] == PORT_WAITING_AFTER) continue;
    axil.write(addr, setup, resp);
    port_reset_case(bus, 1'b0, phases[k], 1, addr, 32'd0, seen, reached);
    port_read_back(addr, seen, setup, data, what);
  end
  for (int offset = 1; offset <= PORT_SWEEP_LIMIT; offset++) begin
    axil.write(addr, setup, resp);
    port_reset_case(bus, 1'b0, PORT_ADDRESS, offset, addr, 32'd0, seen, reached);
    port_read_back(addr, seen, setup, data, what);
    if (!reached) break;
    if (offset == PORT_SWEEP_LIMIT) tb_error($sformatf("%s: read still unanswered %0d edges after it was taken", what, offset));
  end
endtask

// rst or rst_bus on every phase of reads and writes of a global, a receive and a DMA register,
// and of accesses that get DECERR or SLVERR without a reset, then orders on two sessions
task automatic test_regs_reset(bit bus);
  mst_reg_access seen;
  mst_strat_beat last;
  bit reached;
  localparam bit [19:0] NO_REGION = 20'h03000;
  localparam bit [19:0] CACK_LIMIT = MST_REG_RX + 20'h000;
  localparam bit [19:0] TX_BASE_LO = MST_REG_DMA + 20'h010;
  port_model_on = 1'b1;
  wait_edges(4);
  port_register_cases(bus, "global", REG_RTO_MIN, 32'h0002_0000, 32'h0003_0000);
  port_register_cases(bus, "receive", CACK_LIMIT, 32'h0000_0123, 32'h0000_0456);
  port_register_cases(bus, "DMA", TX_BASE_LO, 32'h0001_2340, 32'h000a_bc00);

  // error responses
  port_reset_case(bus, 1'b0, PORT_ADDRESS, 1, NO_REGION, 32'd0, seen, reached);
  port_reset_case(bus, 1'b0, PORT_FIRST_EDGE, 1, NO_REGION, 32'd0, seen, reached);
  port_reset_case(bus, 1'b1, PORT_BOTH, 1, REG_ID, 32'h1234_5678, seen, reached);
  port_reset_case(bus, 1'b1, PORT_FIRST_EDGE, 1, REG_ID, 32'h1234_5678, seen, reached);
  port_read_back(REG_ID, seen, ID_VALUE, 32'h1234_5678, "read-only ID");

  // an active open of session 5 is held while its ISS is hashed, and rst meets it in service
  if (!bus) begin
    port_reset_case(bus, 1'b1, PORT_BOTH, 5, REG_CMD, {16'd0, 8'd5, 5'd0, MST_CMD_OPEN}, seen, reached);
    if (seen == null || seen.met_edge < 0 || seen.start_edge >= seen.met_edge)
      tb_error("the open command was not in service when rst rose");
  end

  port_model_report("end of cases");
  $display("measured: %0d cases, %0d accesses met by rst and answered, %0d responses kept across rst, %0d accesses ended by rst_bus, %0d taken on the first edge after the reset, %0d phases that the port does not have, %0d responses judged by the model, %0d of them on their edge",
           port_cases, port_met, port_held, port_ended, port_first_edge, port_unreached, port_model.answered,
           port_model.timed);
  if (port_model.unmodeled != 0) tb_error($sformatf("%0d accesses outside the register model", port_model.unmodeled));

  // the engine opens sessions and sends orders after the resets
  setup_sessions(2, 1'b1, 32'h8300_0000, 1'b0);
  for (int k = 0; k < 4; k++) begin
    wait_tag_free(2'(k % 4));
    send_order(2'(k % 4), k % 2, TMPL_BIN_BAL, last);
  end
endtask

// MEASURED TARGETS

task automatic test_latency_targets();
  longint latency, worst_arm, worst_commit;
  bit lane4;
  mst_strat_beat a, c;
  mst_wire_frame w;
  setup_sessions(2, 1'b1, 32'h9000_0000, 1'b0, 64'b10);
  if (rate_throttled()) rate_throttle_on(2);
  worst_arm = -1;
  worst_commit = -1;
  for (int k = 0; k < 16; k++) begin
    probe_start(0, (k % 2) ? TMPL_BIN_BAL : TMPL_MIN, latency, lane4);
    if (latency > worst_arm) worst_arm = latency;
  end
  for (int k = 0; k < 16; k++) begin
    drain(100);
    pcs.tx_starts.delete();
    a = arm(2'd1, 1, TMPL_MIN);
    a = field(2'd1, 1, 0, 64'(k));
    c = ctrl(2'd1, 1, 1'b1, 1'b0, edge_count + 8);
    wait_start(w);
    if (w != null && w.start_edge - c.accepted_edge > worst_commit) worst_commit = w.start_edge - c.accepted_edge;
    wait_tag_free(2'd1);
  end
  $display("measured: arm to start word %0d edges (target <= 3, speculative, idle link)", worst_arm);
  $display("measured: commit to start word %0d edges (target <= 8, conservative, idle link)", worst_commit);
  if (worst_arm < 0 || worst_arm > 3) tb_error($sformatf("arm to start word %0d edges, target 3", worst_arm));
  if (worst_commit < 0 || worst_commit > 8) tb_error($sformatf("commit to start word %0d edges, target 8", worst_commit));
  if (rate_throttled()) rate_throttle_check(2);
  check_counters(2, "end of test");
endtask

// One 64-byte order per 10.5 words on one session, arms on alternate 10 and 11 edge gaps
task automatic test_sustained_rate();
  localparam int ORDERS = 200;
  mst_strat_beat arms[ORDERS];
  mst_strat_beat b;
  mst_wire_frame w;
  longint first_start, last_start, base;
  int sent, starts;
  setup_sessions(1, 1'b1, 32'h9100_0000, 1'b0);
  if (rate_throttled()) rate_throttle_on(1);
  drain(100);
  pcs.tx_starts.delete();
  sent = sb.order_frames;
  base = edge_count + 4;
  for (int k = 0; k < ORDERS; k++) begin
    longint at;
    at = base + (21 * k) / 2;
    arms[k] = arm(2'(k % 4), 0, TMPL_MIN, at);
    b = field(2'(k % 4), 0, 0, 64'(k), at + 1, 1'b1);
  end
  wait_beat(b);
  drain();
  starts = 0;
  first_start = -1;
  last_start = -1;
  while (pcs.tx_starts.size() > 0) begin
    w = pcs.tx_starts.pop_front();
    if (first_start < 0) first_start = w.start_edge;
    last_start = w.start_edge;
    starts++;
  end
  foreach (arms[k])
    if (arms[k].accepted_edge != arms[k].at_edge) begin
      tb_error($sformatf("arm %0d accepted on edge %0d, aimed at %0d", k, arms[k].accepted_edge, arms[k].at_edge));
      break;
    end
  if (starts > 1)
    $display("measured: %0d orders in %0d edges, %0.2f edges per order (target 10.5, no arm lost)", starts,
             last_start - first_start, real'(last_start - first_start) / (starts - 1));
  if (sb.order_frames - sent != ORDERS) tb_error($sformatf("%0d of %0d orders sent", sb.order_frames - sent, ORDERS));
  if (sb.outcome_count[MST_ST_REJ_TAG] + sb.outcome_count[MST_ST_REJ_BLOCKS] + sb.outcome_count[MST_ST_REJ_THROTTLED] != 0)
    tb_error($sformatf("arms refused at the target rate"));
  if (rate_throttled()) rate_throttle_check(1);
  check_counters(1, "end of test");
endtask

// DISPATCH
task automatic run_reset(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_core":      fork test_reset_core(); join
    "reset_bus":       fork test_reset_bus(); join
    "regs_rst_core":   fork test_regs_reset(1'b0); join
    "regs_rst_bus":    fork test_regs_reset(1'b1); join
    "latency_targets": fork test_latency_targets(); join
    "sustained_rate":  fork test_sustained_rate(); join
    default:           found = 1'b0;
  endcase
endtask
