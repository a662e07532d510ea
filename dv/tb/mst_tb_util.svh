// Test checks count here as well as in the simulator's own error count
function automatic void tb_error(string what);
  test_errors++;
  $error("%s", what);
endfunction

// RESETS

// Both resets together, released on one edge. Returns on the first edge on which the engine's
// resets are low.
task automatic reset_all(int edges = 16);
  rst <= 1'b1;
  rst_bus <= 1'b1;
  repeat (edges) @(posedge clk);
  rst <= 1'b0;
  rst_bus <= 1'b0;
  repeat (1 + RESET_LAG) @(posedge clk);
endtask

// Called after a test raises or releases a reset port, returns on the edge that samples the port,
// the last one before the engine's reset follows. What the caller does next therefore meets the
// first edge of the engine's new reset state.
task automatic reset_lag();
  repeat (RESET_LAG) @(posedge clk);
endtask

// Engine reset alone: every session and order is lost, the register bus keeps running
task automatic reset_core_alone(int edges = 8);
  rst <= 1'b1;
  repeat (edges) @(posedge clk);
  rst <= 1'b0;
  reset_lag();
  forget_engine_state();
endtask

function automatic void forget_engine_state();
  foreach (sb.sendable[s]) begin
    sb.sendable[s] = 1'b0;
    sb.session_orders[s].delete();
    sb.committed[s].delete();
    peer.conn[s].state = PEER_LISTEN;
  end
  foreach (sb.open_order[t]) sb.open_order[t] = null;
  sb.finals.delete();
  sb.expected.delete();
  sb.unmatched.delete();
  sb.order_beats.delete();
  sb.order_wire.delete();
  sb.next_order_id = 0;
  sb.ip_id_seen = 1'b0;
  strat.pending.delete();
endfunction

task automatic reset_bus_alone(int edges = 8);
  rst_bus <= 1'b1;
  repeat (edges) @(posedge clk);
  rst_bus <= 1'b0;
  reset_lag();
endtask

task automatic wait_edges(int n);
  repeat (n) @(posedge clk);
endtask

// STRATEGY BEATS

function automatic mst_strat_beat beat(bit [1:0] op, bit [1:0] tag, int session, int template_id, int field,
                                       bit [63:0] value, bit commit, bit abort, longint at_edge);
  mst_strat_beat b;
  b = new(op, tag, at_edge);
  b.session = 6'(session);
  b.template_id = 3'(template_id);
  b.field = 2'(field);
  b.value = value;
  b.commit = commit;
  b.abort = abort;
  strat.post(b);
  return b;
endfunction

function automatic mst_strat_beat arm(bit [1:0] tag, int session, int template_id, longint at_edge = 0,
                                      bit commit = 1'b0);
  return beat(MST_OP_ARM, tag, session, template_id, 0, 64'd0, commit, 1'b0, at_edge);
endfunction

function automatic mst_strat_beat field(bit [1:0] tag, int session, int index, bit [63:0] value,
                                        longint at_edge = 0, bit commit = 1'b0, bit abort = 1'b0);
  return beat(MST_OP_FIELD, tag, session, 0, index, value, commit, abort, at_edge);
endfunction

function automatic mst_strat_beat ctrl(bit [1:0] tag, int session, bit commit, bit abort, longint at_edge = 0);
  return beat(MST_OP_CTRL, tag, session, 0, 0, 64'd0, commit, abort, at_edge);
endfunction

task automatic wait_beat(mst_strat_beat b);
  strat.wait_accepted(b);
endtask

// Next start word on the wire, or null after the timeout
task automatic wait_start(output mst_wire_frame w, input int timeout = 2000);
  w = null;
  repeat (timeout) begin
    if (pcs.tx_starts.size() > 0) begin
      w = pcs.tx_starts.pop_front();
      return;
    end
    @(negedge clk);
  end
  tb_error($sformatf("no frame started within %0d edges", timeout));
endtask

task automatic wait_status_count(int count, int timeout = 4000);
  repeat (timeout) begin
    if (sb.statuses >= count) return;
    @(negedge clk);
  end
  tb_error($sformatf("%0d status beats after %0d edges, %0d expected", sb.statuses, timeout, count));
endtask

// Waits until the link, the peer and the scoreboard have nothing left in flight
task automatic drain(int quiet_edges = 200, int timeout = 20000);
  int quiet;
  quiet = 0;
  repeat (timeout) begin
    @(negedge clk);
    if (pcs.rx_idle() && peer.out_queue.size() == 0 && peer.in_queue.size() == 0 && sb.finals.size() == 0 &&
        strat.pending.size() == 0)
      quiet++;
    else quiet = 0;
    if (quiet >= quiet_edges) return;
  end
endtask

// TEMPLATES

function automatic mst_template order_template(int length, int seed_byte = 8'h41);
  mst_template t;
  t = new();
  for (int i = 0; i < length; i++) t.payload.push_back(8'(seed_byte + (i % 26)));
  return t;
endfunction

// Limit 0 gives the largest magnitude that template commit accepts for the field
function automatic void add_field(mst_template t, int index, int offset, bit [1:0] kind, int width, int scale = 0,
                                  bit [63:0] limit = 0);
  t.field[index].valid = 1'b1;
  t.field[index].offset = offset;
  t.field[index].kind = kind;
  t.field[index].width = width;
  t.field[index].scale = scale;
  t.field[index].plus_sign = 1'b0;
  t.field[index].limit = (limit != 0) ? limit : (kind == MST_FK_ASCII) ? ascii_limit(width, scale) : binary_limit(width);
endfunction

function automatic bit [63:0] binary_limit(int width);
  return (64'd1 << (8 * width - 1)) - 1;
endfunction

function automatic bit [63:0] ascii_limit(int width, int scale);
  int digits;
  bit [63:0] limit;
  digits = width - 1 - ((scale > 0) ? 1 : 0);
  if (digits > 15) digits = 15;
  limit = 1;
  repeat (digits) limit = limit * 10;
  return limit - 1;
endfunction

// FIX NewOrderSingle with price and, unless left out, quantity as ASCII late fields
function automatic mst_template fix_template(int qty_width = 8, int price_width = 10, int price_scale = 2,
                                             bit with_quantity = 1'b1);
  mst_template t;
  string text, qty, price;
  qty = "";
  price = "";
  repeat (qty_width) qty = {qty, "0"};
  repeat (price_width) price = {price, "0"};
  text = {"8=FIX.4.4", "\001", "9=000", "\001", "35=D", "\001", "49=MASIRAH", "\001", "56=EXCH", "\001",
          "11=ORD0000001", "\001", "55=ACME", "\001", "54=1", "\001", "38=", qty, "\001", "44=", price, "\001",
          "40=2", "\001", "10=000", "\001"};
  t = new();
  for (int i = 0; i < text.len(); i++) t.payload.push_back(text[i]);
  t.fix_en = 1'b1;
  if (with_quantity) add_field(t, 0, fix_find(t.payload, "\00138=", 0) + 4, MST_FK_ASCII, qty_width, 0);
  add_field(t, 1, fix_find(t.payload, "\00144=", 0) + 4, MST_FK_ASCII, price_width, price_scale);
  return t;
endfunction

// REGISTER PORT MODEL
// Tests of the register port across resets turn the model on. It then sees every edge and
// judges every access, whichever task made it.
mst_reg_port_model port_model = new();
bit                port_model_on;
int                port_errors_reported;

always @(posedge clk)
  if (port_model_on) begin
    axil_edge_t p;
    p.rst     = engine_rst === 1'b1;
    p.rst_bus = engine_rst_bus === 1'b1;
    p.awvalid = axil_awvalid === 1'b1;
    p.awready = axil_awready === 1'b1;
    p.wvalid  = axil_wvalid === 1'b1;
    p.wready  = axil_wready === 1'b1;
    p.bvalid  = axil_bvalid === 1'b1;
    p.bready  = axil_bready === 1'b1;
    p.arvalid = axil_arvalid === 1'b1;
    p.arready = axil_arready === 1'b1;
    p.rvalid  = axil_rvalid === 1'b1;
    p.rready  = axil_rready === 1'b1;
    p.awaddr  = axil_awaddr;
    p.araddr  = axil_araddr;
    p.wdata   = axil_wdata;
    p.wstrb   = axil_wstrb;
    p.bresp   = axil_bresp;
    p.rresp   = axil_rresp;
    p.rdata   = axil_rdata;
    port_model.step(edge_count, p);
  end

// Model errors not yet counted, with the case that made them
function automatic void port_model_report(string what);
  while (port_errors_reported < port_model.errors.size()) begin
    tb_error($sformatf("%s: %s", what, port_model.errors[port_errors_reported]));
    port_errors_reported++;
  end
endfunction

// END OF TEST

task automatic finish_test();
  int errors;
  drain();
  if (port_model_on) begin
    port_model_report("end of test");
    if (port_model.open_count() != 0)
      tb_error($sformatf("%0d register accesses taken by the port were never answered", port_model.open_count()));
  end
  sb.final_check(peer, check_streams);
  errors = throttle_finish();
  sb.report();
  pcs.close_pcaps();
  errors += test_errors + sb.errors + pcs.tx_protocol_errors + peer.checksum_errors + host_mem.protocol_errors + axil.timeouts;
  foreach (peer.conn[s]) errors += peer.conn[s].retransmit_mismatches;
  if (pcs.tx_unknown_edges > 0) errors++;
  if (strat.unknown_ready > 0) errors++;
  $display("pcs: %0d good and %0d bad frames sent by the engine, %0d received by it, minimum gap %0d bytes",
           pcs.tx_good, pcs.tx_bad, pcs.rx_sent, (pcs.tx_good > 1) ? pcs.ipg_min : 0);
  $display("strategy: %0d beats aimed at an edge were accepted late", strat.late_beats);
  if (errors != 0) $fatal(1, "test %s FAILED with %0d errors", test_name, errors);
  $display("test %s PASSED", test_name);
  $finish;
endtask
