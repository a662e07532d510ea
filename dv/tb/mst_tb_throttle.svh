// THROTTLE MODEL GLUE
// A test turns the model on with throttle_on(). From then on every THR_* write, THR_TICK_CYCLES
// write and open command seen at the ports and every reset of the engine is posted to it, the
// scoreboard posts the ARMs and order ends, and the model is stepped a fixed lag behind the
// current edge, far enough for the scoreboard to have judged every order that ended before it.

localparam [19:0] REG_THR_TICK_CYCLES = MST_REG_GLOBAL + 20'h068;
localparam [19:0] REG_S_THR_EN        = 20'h20;
localparam [19:0] REG_S_THR_BURST     = 20'h24;
localparam [19:0] REG_S_THR_PERIOD    = 20'h28;
localparam [19:0] REG_S_THR_HOST      = 20'h2c;
localparam [19:0] REG_S_THR_TOKENS    = 20'h74;
localparam integer THR_LAG            = 1000;
localparam integer THR_COUNTER_SLACK  = 32;     // edges from a rejection to its counter update

typedef struct {
  int     session;
  longint lo;
  longint hi;
  int     value;
  bit     counter;   // counter 5 instead of THR_TOKENS
  string  what;
} thr_read_t;

thr_read_t thr_reads[$];
longint    thr_rst_edge;
bit        thr_rst_pending;
bit [31:0] thr_shadow[64][4];
bit [31:0] thr_tick_shadow;
longint    thr_hold = -1;     // the model stays before this edge while a test still has events of it to post

// register write seen at the port, paired with its response
bit [19:0] thr_aw_addr;
bit [31:0] thr_w_data;
bit [ 3:0] thr_w_strb;
bit        thr_b_was_valid;
bit        thr_b_taken;
longint    thr_b_rise;

function automatic bit [31:0] thr_merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
  for (int i = 0; i < 4; i++) if (strb[i]) old[8*i+:8] = data[8*i+:8];
  return old;
endfunction

function automatic void thr_shadow_reset();
  foreach (thr_shadow[s]) begin
    thr_shadow[s][THR_REG_EN] = 0;
    thr_shadow[s][THR_REG_BURST] = THR_BURST_RESET;
    thr_shadow[s][THR_REG_PERIOD] = THR_PERIOD_RESET;
    thr_shadow[s][THR_REG_HOST] = 0;
  end
  thr_tick_shadow = THR_TICK_RESET;
endfunction

always @(posedge clk) begin
  if (engine_rst) begin
    thr_rst_edge = edge_count + 1;
    thr_rst_pending = 1'b1;
  end
  if (axil_awvalid === 1'b1 && axil_awready === 1'b1) thr_aw_addr = axil_awaddr;
  if (axil_wvalid === 1'b1 && axil_wready === 1'b1) begin
    thr_w_data = axil_wdata;
    thr_w_strb = axil_wstrb;
  end
  if (axil_bvalid === 1'b1 && axil_bready === 1'b1) thr_b_taken = 1'b1;
end

// A write answered OKAY on edge b
function automatic void thr_on_write(longint b);
  bit [19:0] offset;
  int s;
  if (thr_aw_addr == REG_THR_TICK_CYCLES) begin
    thr_tick_shadow = thr_merge(thr_tick_shadow, thr_w_data, thr_w_strb);
    sb.thr.tick_write(b, thr_tick_shadow[15:0]);
    return;
  end
  if (thr_aw_addr == REG_CMD && thr_w_data[2:0] inside {MST_CMD_OPEN, MST_CMD_LISTEN}) begin
    sb.thr.open(thr_w_data[13:8], b);
    return;
  end
  if (thr_aw_addr < MST_REG_SESSION || thr_aw_addr >= MST_REG_SESSION + 20'(64 * SESSION_STRIDE)) return;
  s = (thr_aw_addr - MST_REG_SESSION) / SESSION_STRIDE;
  offset = (thr_aw_addr - MST_REG_SESSION) % SESSION_STRIDE;
  offset[1:0] = 2'b00;
  if (offset < REG_S_THR_EN || offset > REG_S_THR_HOST) return;
  thr_shadow[s][(offset - REG_S_THR_EN) / 4] = thr_merge(thr_shadow[s][(offset - REG_S_THR_EN) / 4], thr_w_data, thr_w_strb);
  sb.thr.reg_write(s, (offset - REG_S_THR_EN) / 4, thr_shadow[s][(offset - REG_S_THR_EN) / 4], b);
endfunction

always @(negedge clk) begin
  #0.7;
  if (sb != null && sb.thr != null) begin
    if (thr_rst_pending && !engine_rst) begin
      // ARMs whose status rst took away are judged no more
      sb.thr.forget_unobserved();
      sb.thr_open.delete();
      sb.thr_rejected.delete();
      sb.thr.reset(thr_rst_edge);
      thr_shadow_reset();
      thr_rst_pending = 1'b0;
    end
    if (axil_bvalid === 1'b1 && (!thr_b_was_valid || thr_b_taken)) begin
      thr_b_rise = edge_count;
      if (axil_bresp == MST_RESP_OKAY && !engine_rst) thr_on_write(edge_count);
    end
    if (edge_count > THR_LAG) throttle_advance((thr_hold >= 0 && thr_hold <= edge_count - THR_LAG) ? thr_hold - 1 : edge_count - THR_LAG);
  end
  thr_b_was_valid = axil_bvalid === 1'b1;
  thr_b_taken = 1'b0;
end

function automatic void throttle_on();
  sb.thr = new();
  thr_shadow_reset();
  sb.thr.reset(thr_rst_edge);
  thr_rst_pending = 1'b0;
endfunction

// Reads of THR_TOKENS and counter 5 are judged once the model has passed their window
function automatic void throttle_advance(longint h);
  sb.thr.advance(h);
  for (int i = 0; i < thr_reads.size(); i++)
    if (thr_reads[i].hi <= h) begin
      thr_judge_read(thr_reads[i]);
      thr_reads.delete(i);
      i--;
    end
endfunction

function automatic void thr_judge_read(thr_read_t r);
  bit ok;
  int low, high;
  if (r.counter) begin
    // the read returns the count before any increment still in the update pipeline
    low = sb.thr.throttled_count(r.session, r.lo - THR_COUNTER_SLACK);
    high = sb.thr.throttled_count(r.session, r.hi);
    ok = r.value >= low && r.value <= high;
    if (!ok) begin
      tb_error($sformatf("%s: session %0d throttled counter reads %0d, model %0d to %0d", r.what, r.session, r.value, low, high));
    end
  end else begin
    ok = sb.thr.tokens_ok(r.session, r.lo, r.hi, r.value);
    if (!ok) begin
      tb_error($sformatf("%s: session %0d THR_TOKENS reads %0d between edges %0d and %0d, model %0d to %0d", r.what, r.session,
                         r.value, r.lo, r.hi, sb.thr.tokens(r.session, r.lo), sb.thr.tokens(r.session, r.hi)));
    end
  end
endfunction

// REGISTER ACCESS

task automatic thr_write(int s, int which, bit [31:0] value, output bit [1:0] resp, input bit [3:0] strb = 4'hf);
  axil.write(session_reg(s, REG_S_THR_EN + 20'(4 * which)), value, resp, strb);
endtask

task automatic thr_write_ok(int s, int which, bit [31:0] value);
  bit [1:0] resp;
  thr_write(s, which, value, resp);
  if (resp != MST_RESP_OKAY) tb_error($sformatf("session %0d THR register %0d write %0d answered %0d", s, which, value, resp));
endtask

// Enable with a burst and period, the burst and period written first
task automatic thr_setup(int s, int burst, int period, bit host = 1'b0);
  thr_write_ok(s, THR_REG_BURST, burst);
  thr_write_ok(s, THR_REG_PERIOD, period);
  thr_write_ok(s, THR_REG_HOST, host);
  thr_write_ok(s, THR_REG_EN, 1);
endtask

// THR_TOKENS, judged against the model over the edges of the access
task automatic thr_read_tokens(int s, output int value, input string what = "THR_TOKENS");
  bit [31:0] data;
  thr_read_t r;
  r.lo = edge_count;
  axil.read_ok(session_reg(s, REG_S_THR_TOKENS), data);
  r.hi = edge_count;
  r.session = s;
  r.value = data[9:0];
  r.counter = 1'b0;
  r.what = what;
  if (data[31:10] != 0) tb_error($sformatf("%s: session %0d THR_TOKENS reads %08h, bits 31:10 set", what, s, data));
  thr_reads.push_back(r);
  value = data[9:0];
endtask

task automatic thr_read_counter(int s, output longint value, input string what = "counter 5");
  bit [31:0] low, high;
  thr_read_t r;
  r.lo = edge_count;
  axil.read_ok(MST_REG_COUNTER + 20'(s * 64 + CNT_THROTTLED * 8), low);
  axil.read_ok(MST_REG_COUNTER + 20'(s * 64 + CNT_THROTTLED * 8 + 4), high);
  r.hi = edge_count;
  r.session = s;
  value = {high[15:0], low};
  r.value = int'(value);
  r.counter = 1'b1;
  r.what = what;
  if (INSTR_EN != 0) thr_reads.push_back(r);
  else if (value != 0) tb_error($sformatf("%s: counter reads %0d in a build without instrumentation", what, value));
endtask

// END OF TEST

function automatic int throttle_finish();
  int errors;
  if (sb.thr == null) return 0;
  throttle_advance(edge_count);
  foreach (thr_reads[i]) thr_judge_read(thr_reads[i]);
  thr_reads.delete();
  sb.thr.final_check();
  sb.thr.report();
  foreach (sb.thr.errors[i]) $error("throttle model: %s", sb.thr.errors[i]);
  foreach (sb.thr_open[key]) $error("throttle model: order id %0d never got a status that tells its throttle outcome", sb.thr_open[key].order_id);
  errors = sb.thr.errors.size() + sb.thr_open.size();
  return errors;
endfunction
