// SESSION REGISTERS OF HOST SEGMENTS
localparam [19:0] REG_S_HOST_SEGMENTS = 20'h68;
localparam [19:0] REG_S_HOST_BYTES    = 20'h6c;

localparam int    RELEASE_HOLD_EDGES  = 8;

// SEGMENTS FROM THE SCAPY CASES

bytes_t release_cases[string];

task automatic load_release_cases();
  if (release_cases.size() == 0) load_cases("dv/tests/cases/release_segments.txt", release_cases);
endtask

function automatic bytes_t release_case(string name);
  bytes_t none;
  if (!release_cases.exists(name)) begin
    tb_error($sformatf("scapy case %s is missing", name));
    return none;
  end
  return release_cases[name];
endfunction

// HOST SEGMENTS ACROSS RST_BUS

localparam int    KEEP_FIRST_BEAT      = 0;   // first payload beat of the segment
localparam int    KEEP_MIDDLE_BEAT     = 1;   // a payload beat halfway through it
localparam int    KEEP_LAST_BEAT       = 2;   // its last payload beat
localparam int    KEEP_DESCRIPTOR      = 3;   // the read of its descriptor
localparam int    KEEP_POINTS          = 4;
localparam string KEEP_NAME[KEEP_POINTS] = '{"on the first payload beat", "halfway through the payload",
                                             "on the last payload beat", "on the descriptor read"};
localparam int    KEEP_SESSIONS        = 2;

// Read monitor and its trigger
bit         keep_armed;
bit         keep_software_idle;
bit [63:0]  keep_cut_address;      // read beat that raises rst_bus
bit         keep_fired;
bit         keep_released;
int         keep_hold;
bit [63:0]  keep_ar_queue[$];
int         keep_r_beat;

// Software's segments of each session since its open, in ring order, and where the next goes
host_segment_t keep_wanted[KEEP_SESSIONS][$];
bit [63:0]     keep_buffer_next;

// The beat is seen before its edge, and the port raised at once puts the engine's reset on the
// edge after the beat
always @(negedge clk)
  if (!engine_rst_bus && keep_armed && keep_software_idle && !keep_fired && axi_rvalid === 1'b1 &&
      axi_rready === 1'b1 && keep_ar_queue.size() > 0 && keep_ar_queue[0] + 64'(16 * keep_r_beat) == keep_cut_address) begin
    rst_bus <= 1'b1;
    keep_fired = 1'b1;
    keep_hold = 0;
  end

always @(posedge clk) begin
  if (engine_rst_bus) begin
    keep_ar_queue.delete();
    keep_r_beat = 0;
  end else begin
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) keep_ar_queue.push_back(axi_araddr);
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && keep_ar_queue.size() > 0) begin
      keep_r_beat++;
      if (axi_rlast === 1'b1) begin
        void'(keep_ar_queue.pop_front());
        keep_r_beat = 0;
      end
    end
  end

  // the port is released after it was sampled high on RELEASE_HOLD_EDGES edges
  if (keep_fired && !keep_released && rst_bus === 1'b1) begin
    keep_hold++;
    if (keep_hold >= RELEASE_HOLD_EDGES) begin
      rst_bus <= 1'b0;
      keep_released = 1'b1;
    end
  end
end

// Segment s.k into a buffer of its own, the doorbell left to the caller. Returns the address of
// the read beat of the chosen point.
task automatic keep_submit(int s, host_segment_t h, int point, output bit [63:0] cut_address);
  bit [63:0] address;
  int length;
  length = h.payload.size();
  address = keep_buffer_next;
  keep_buffer_next += 64'((length + 15) / 16 * 16);
  case (point)
    KEEP_FIRST_BEAT:  cut_address = address;
    KEEP_MIDDLE_BEAT: cut_address = address + 64'((length / 2) / 16 * 16);
    KEEP_LAST_BEAT:   cut_address = address + 64'((length - 1) / 16 * 16);
    default:          cut_address = TX_RING_ADDR + 64'(TX_DESCRIPTOR_BYTES) * (tx_prod & ((16'd1 << tx_ring_log2) - 1));
  endcase
  host_segment_submit(s, h.payload, h.flags, 1'b0, address, 1'b0);
endtask

task automatic keep_doorbell();
  axil.write_ok(REG_TX_PROD, {16'd0, tx_prod});
endtask

function automatic int keep_bytes(int s, int count);
  int n = 0;
  for (int i = 0; i < count && i < keep_wanted[s].size(); i++) n += keep_wanted[s][i].payload.size();
  return n;
endfunction

// Segments of session s that the wire has carried since the open, a prefix of what software wanted
function automatic int keep_model_count(int s);
  return keep_wanted[s].size() - sb.host_queue[s].size();
endfunction

task automatic keep_read(int s, output bit [31:0] segments, output bit [31:0] bytes, output bit ok);
  bit [1:0] resp_segments, resp_bytes;
  axil.read(session_reg(s, REG_S_HOST_SEGMENTS), segments, resp_segments);
  axil.read(session_reg(s, REG_S_HOST_BYTES), bytes, resp_bytes);
  ok = resp_segments == MST_RESP_OKAY && resp_bytes == MST_RESP_OKAY;
  if (!ok)
    tb_error($sformatf("session %0d: HOST_SEGMENTS read answered %b and HOST_BYTES %b, OKAY expected", s,
                       resp_segments, resp_bytes));
endtask

task automatic keep_expect(int s, int segments, int bytes, string when);
  bit [31:0] got_segments, got_bytes;
  bit ok;
  keep_read(s, got_segments, got_bytes, ok);
  if (got_segments != 32'(segments) || got_bytes != 32'(bytes))
    tb_error($sformatf("session %0d %s: HOST_SEGMENTS %0d and HOST_BYTES %0d, model %0d and %0d", s, when, got_segments,
                       got_bytes, segments, bytes));
endtask

// Waits until the engine has sent nothing new for 'quiet' edges
task automatic keep_wire_quiet(int quiet = 1500, int timeout = 60000);
  int frames, still;
  longint start;
  start = edge_count;
  frames = sb.host_frames;
  still = 0;
  while (still < quiet && edge_count - start < timeout) begin
    wait_edges(100);
    if (sb.host_frames == frames && peer.out_queue.size() == 0) still += 100;
    else still = 0;
    frames = sb.host_frames;
  end
  drain();
endtask

// Every host byte of session s reached the peer exactly once, in ring order
function automatic void keep_stream_check(int s, string when);
  bytes_t want, got;
  for (int i = 0; i < keep_wanted[s].size(); i++)
    for (int k = 0; k < keep_wanted[s][i].payload.size(); k++) want.push_back(keep_wanted[s][i].payload[k]);
  got = peer.received_stream(s);
  if (got.size() != want.size()) begin
    tb_error($sformatf("session %0d %s: the peer holds %0d host bytes, %0d were submitted once each", s, when,
                       got.size(), want.size()));
    return;
  end
  foreach (got[i])
    if (got[i] != want[i]) begin
      tb_error($sformatf("session %0d %s: peer stream differs from the submitted segments at byte %0d", s, when, i));
      return;
    end
endfunction

// Twelve segments on the two sessions, and rst_bus on the chosen read beat of the sixth. Software
// then reads how many segments of each session were kept and submits the rest again.
task automatic keep_round(int point);
  bit [63:0] cut_address, address;
  bit [31:0] kept[KEEP_SESSIONS], kept_bytes[KEEP_SESSIONS];
  bit ok;
  longint start;
  string what;
  what = $sformatf("after rst_bus %s", KEEP_NAME[point]);
  for (int s = 0; s < KEEP_SESSIONS; s++)
    if (sb.host_queue[s].size() != 0) tb_error($sformatf("session %0d: %0d segments of the last round never sent", s,
                                                         sb.host_queue[s].size()));

  keep_fired = 1'b0;
  keep_released = 1'b0;
  keep_software_idle = 1'b0;
  for (int k = 0; k < 12; k++) begin
    host_segment_t h;
    int s;
    s = k % KEEP_SESSIONS;
    h.payload = host_payload($urandom_range(300, 1400), s);
    h.flags = 8'h08;
    keep_wanted[s].push_back(h);
    keep_submit(s, h, point, address);
    if (k == 5) cut_address = address;
  end
  keep_cut_address = cut_address;
  keep_armed = 1'b1;
  keep_doorbell();
  keep_software_idle = 1'b1;
  start = edge_count;
  while (!keep_fired && edge_count - start < 40000) @(negedge clk);
  keep_armed = 1'b0;
  if (!keep_fired) begin
    tb_error($sformatf("rst_bus never found the read beat at %h %s", cut_address, KEEP_NAME[point]));
    return;
  end
  wait (keep_released);
  wait_edges(2);

  // what the wire carried against the registers
  keep_wire_quiet();
  for (int s = 0; s < KEEP_SESSIONS; s++) begin
    int model;
    model = keep_model_count(s);
    if (peer.conn[s].stream_len != keep_bytes(s, model))
      tb_error($sformatf("session %0d %s: the peer holds %0d bytes, the %0d segments on the wire carried %0d", s, what,
                         peer.conn[s].stream_len, model, keep_bytes(s, model)));
    keep_read(s, kept[s], kept_bytes[s], ok);
    $display("session %0d %s: %0d of %0d segments kept on the wire, HOST_SEGMENTS %0d, HOST_BYTES %0d", s, what, model,
             keep_wanted[s].size(), kept[s], kept_bytes[s]);
    if (kept[s] != 32'(model) || kept_bytes[s] != 32'(keep_bytes(s, model)))
      tb_error($sformatf("session %0d %s: HOST_SEGMENTS %0d and HOST_BYTES %0d, model %0d and %0d", s, what, kept[s],
                         kept_bytes[s], model, keep_bytes(s, model)));
  end

  // software knows only the registers
  host_rings_setup(4, 4, 10, DMA_TX_RING);
  for (int s = 0; s < KEEP_SESSIONS; s++) begin
    sb.host_queue[s].delete();
    if (kept[s] > keep_wanted[s].size()) begin
      tb_error($sformatf("session %0d %s: HOST_SEGMENTS %0d, but only %0d were submitted", s, what, kept[s],
                         keep_wanted[s].size()));
      kept[s] = keep_wanted[s].size();
    end
    for (int i = kept[s]; i < keep_wanted[s].size(); i++) begin
      keep_submit(s, keep_wanted[s][i], KEEP_FIRST_BEAT, address);
      keep_doorbell();
    end
  end
  wait_tx_consumed();
  keep_wire_quiet();
  for (int s = 0; s < KEEP_SESSIONS; s++) begin
    keep_expect(s, keep_wanted[s].size(), keep_bytes(s, keep_wanted[s].size()), {what, " and the segments submitted again"});
    keep_stream_check(s, what);
  end
endtask

// Host segments on sessions 0 and 1 with slow payload reads, rst_bus raised at four points of a
// segment's reads. HOST_SEGMENTS and HOST_BYTES must match the segments that reached the wire,
// so that software can submit exactly the rest again. The registers read 0 after reset and after
// each open, keep their values across rst_bus, and count on after it.
task automatic test_host_segments_bus_reset();
  bit [3:0] state;
  host_init();
  host_timers(391, 1000, 100, 50, 60000);
  for (int s = 0; s < KEEP_SESSIONS; s++) keep_expect(s, 0, 0, "after reset");
  host_rings_setup(4, 4, 10, DMA_TX_RING);
  host_mem.read_latency = 40;
  keep_buffer_next = TX_DATA_ADDR;
  for (int s = 0; s < KEEP_SESSIONS; s++) begin
    session_setup(s, 1'b0, 1'b0, 1'b0);
    session_open(s, 32'h6600_0000 + 32'(s) * 32'h0100_0000);
    keep_expect(s, 0, 0, "after the open");
  end

  // a few segments sent whole before any reset
  for (int k = 0; k < 6; k++) begin
    host_segment_t h;
    bit [63:0] address;
    h.payload = host_payload($urandom_range(100, 1400), k % KEEP_SESSIONS);
    h.flags = 8'h08;
    keep_wanted[k % KEEP_SESSIONS].push_back(h);
    keep_submit(k % KEEP_SESSIONS, h, KEEP_FIRST_BEAT, address);
  end
  keep_doorbell();
  wait_tx_consumed();
  keep_wire_quiet();
  for (int s = 0; s < KEEP_SESSIONS; s++)
    keep_expect(s, keep_wanted[s].size(), keep_bytes(s, keep_wanted[s].size()), "after the first segments");

  // rst_bus with nothing in flight leaves the counts alone
  reset_bus_alone();
  wait_edges(4);
  for (int s = 0; s < KEEP_SESSIONS; s++)
    keep_expect(s, keep_wanted[s].size(), keep_bytes(s, keep_wanted[s].size()), "after a quiet rst_bus");
  host_rings_setup(4, 4, 10, DMA_TX_RING);

  for (int point = 0; point < KEEP_POINTS; point++) keep_round(point);

  // an abort keeps the counts, a passive and an active open clear them
  session_command(1, MST_CMD_ABORT, 32'd0, 1'b0);
  sb.session_reset(1, edge_count);
  wait_edges(400);
  keep_expect(1, keep_wanted[1].size(), keep_bytes(1, keep_wanted[1].size()), "after its abort");
  session_command(1, MST_CMD_LISTEN, 32'd0, 1'b0);
  session_state(1, state);
  if (state != MST_STATE_LISTEN) tb_error($sformatf("session 1 in state %0d after the passive open", state));
  keep_expect(1, 0, 0, "after the passive open");
  session_command(1, MST_CMD_ABORT, 32'd0, 1'b0);
  keep_wanted[1].delete();
  peer.conn[1].state = PEER_LISTEN;
  session_open(1, 32'h6800_0000);
  keep_expect(1, 0, 0, "after the second active open");
  for (int k = 0; k < 3; k++) begin
    host_segment_t h;
    bit [63:0] address;
    h.payload = host_payload($urandom_range(100, 1400), 1);
    h.flags = 8'h08;
    keep_wanted[1].push_back(h);
    keep_submit(1, h, KEEP_FIRST_BEAT, address);
  end
  keep_doorbell();
  wait_tx_consumed();
  keep_wire_quiet();
  for (int s = 0; s < KEEP_SESSIONS; s++) begin
    keep_expect(s, keep_wanted[s].size(), keep_bytes(s, keep_wanted[s].size()), "at the end");
    keep_stream_check(s, "at the end");
  end
  host_final_check();
  $display("measured: %0d and %0d host segments wanted on sessions 0 and 1 since their last open, %0d rst_bus resets",
           keep_wanted[0].size(), keep_wanted[1].size(), KEEP_POINTS + 1);
endtask

// RING BASE ALIGNMENT

function automatic bit [31:0] strobe_merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobes);
  for (int k = 0; k < 4; k++) if (strobes[k]) old[8*k+:8] = data[8*k+:8];
  return old;
endfunction

// One write, which must be refused and change nothing, or be taken with its strobes
task automatic base_write(string name, bit [19:0] addr, bit [31:0] data, bit [3:0] strobes, bit refused, string why);
  bit [31:0] old_value, after, want;
  bit [1:0] resp;
  axil.read_ok(addr, old_value);
  axil.write(addr, data, resp, strobes);
  axil.read_ok(addr, after);
  want = refused ? old_value : strobe_merge(old_value, data, strobes);
  if (resp != (refused ? MST_RESP_SLVERR : MST_RESP_OKAY))
    tb_error($sformatf("%s: write of %08h with strobes %b (%s) answered %b, %s expected", name, data, strobes, why, resp,
                       refused ? "SLVERR" : "OKAY"));
  if (after != want)
    tb_error($sformatf("%s: write of %08h with strobes %b (%s) left %08h, %08h expected", name, data, strobes, why,
                       after, want));
endtask

// Every strobe pattern of one byte lane with all ones and with the low bits clear, then the upper lanes
// Each write starts from the aligned value, so one that was wrongly taken does not decide the next.
task automatic base_strobe_checks(string name, bit [19:0] addr, bit [31:0] low_mask, bit [31:0] aligned);
  for (int k = 0; k < 4; k++) begin
    axil.write_ok(addr, aligned);
    base_write(name, addr, 32'hffff_ffff, 4'(1 << k), (strobe_merge(aligned, 32'hffff_ffff, 4'(1 << k)) & low_mask) != 0,
               $sformatf("byte %0d all ones", k));
    axil.write_ok(addr, aligned);
    base_write(name, addr, ~low_mask, 4'(1 << k), (strobe_merge(aligned, ~low_mask, 4'(1 << k)) & low_mask) != 0,
               $sformatf("byte %0d with the low bits clear", k));
  end
  axil.write_ok(addr, aligned);
  base_write(name, addr, 32'h5a5a_ffff, 4'b1100, (strobe_merge(aligned, 32'h5a5a_ffff, 4'b1100) & low_mask) != 0,
             "upper half, low bits set in the unwritten lanes");
endtask

// Low bits 'bits' must be clear in the value after the strobes. The rule is checked with the ring
// disabled, then every write is refused with the ring enabled.
task automatic base_rule_check(string name, bit [19:0] addr, int bits, bit [31:0] aligned, bit [31:0] ring_bit);
  bit [31:0] low_mask;
  low_mask = (32'd1 << bits) - 1;
  base_write(name, addr, aligned, 4'hf, 1'b0, "aligned");
  for (int b = 0; b < bits; b++) begin
    axil.write_ok(addr, aligned);
    base_write(name, addr, (aligned ^ 32'h0101_0000) | (32'd1 << b), 4'hf, 1'b1, $sformatf("bit %0d set", b));
  end
  base_strobe_checks(name, addr, low_mask, aligned);
  base_write(name, addr, aligned ^ 32'h0101_0000, 4'hf, 1'b0, "another aligned value");
  axil.write_ok(addr, aligned);
  axil.write_ok(REG_DMA_CONTROL, ring_bit);
  base_write(name, addr, aligned ^ 32'h0010_0000, 4'hf, 1'b1, "aligned, ring enabled");
  base_write(name, addr, aligned | 32'd1, 4'hf, 1'b1, "bit 0 set, ring enabled");
  axil.write_ok(REG_DMA_CONTROL, 32'd0);
endtask

// The transmit ring base has a rule only if the interface gives one. Each low bit must either be
// refused and leave the register alone, or be taken and read back as written, the refused bits
// must be the lowest ones, and partial strobes must follow the same bits. +TX_BASE_LOW_BITS=n
// demands exactly bits n-1:0.
task automatic tx_base_check();
  bit [31:0] old_value, after, refused, aligned, data;
  bit [1:0] resp;
  int demanded;
  if (!$value$plusargs("TX_BASE_LOW_BITS=%d", demanded)) demanded = -1;
  aligned = 32'h0012_0000;
  refused = 0;
  for (int b = 0; b < 16; b++) begin
    axil.write_ok(REG_TX_BASE_LO, aligned);
    axil.read_ok(REG_TX_BASE_LO, old_value);
    data = aligned | (32'd1 << b);
    axil.write(REG_TX_BASE_LO, data, resp);
    axil.read_ok(REG_TX_BASE_LO, after);
    if (resp == MST_RESP_SLVERR) begin
      refused[b] = 1'b1;
      if (after != old_value) tb_error($sformatf("transmit ring base: refused write of %08h left %08h, %08h expected", data, after, old_value));
    end else if (resp == MST_RESP_OKAY) begin
      if (after != data) tb_error($sformatf("transmit ring base: write of %08h answered OKAY but reads %08h", data, after));
    end else tb_error($sformatf("transmit ring base: write of %08h answered %b", data, resp));
  end
  if ((refused & (refused + 1)) != 0) tb_error($sformatf("transmit ring base: refused low bits %04h are not the lowest ones", refused));
  if (demanded >= 0 && refused != (32'd1 << demanded) - 1)
    tb_error($sformatf("transmit ring base: refused low bits %04h, bits %0d:0 expected", refused, demanded - 1));
  $display("transmit ring base: low bits %04h refused", refused);
  axil.write_ok(REG_TX_BASE_LO, aligned);
  base_strobe_checks("transmit ring base", REG_TX_BASE_LO, refused, aligned);
  axil.write_ok(REG_TX_BASE_LO, aligned);
endtask

// Misaligned and partial writes of the ring bases, then aligned bases below their natural
// boundaries that the rings must use
task automatic test_ring_base_align();
  localparam bit [63:0] RX_BASE    = 64'h0000_0002_0050_0800;
  localparam bit [63:0] EVENT_BASE = 64'h0000_0003_0001_0020;
  bit [31:0] value;
  bit [63:0] record;
  int taken;
  host_init();
  host_timers(391, 1000, 100, 50, 60000);
  axil.write_ok(REG_RX_SIZE, 32'd2);
  axil.write_ok(REG_EVENT_SIZE, 32'd6);

  base_rule_check("receive ring base", REG_RX_BASE_LO, 11, 32'h0040_0800, DMA_RX_RING);
  base_rule_check("event ring base", REG_EVENT_BASE_LO, 5, 32'h0040_0060, DMA_EVENT_RING);
  tx_base_check();

  // the upper words have no rule
  base_write("receive ring base bits 63:32", REG_RX_BASE_HI, 32'h0000_07ff, 4'hf, 1'b0, "any value");
  base_write("event ring base bits 63:32", REG_EVENT_BASE_HI, 32'h0000_001f, 4'hf, 1'b0, "any value");

  // aligned writes take effect
  axil.write_ok(REG_TX_BASE_LO, TX_RING_ADDR[31:0]);
  axil.write_ok(REG_TX_BASE_HI, TX_RING_ADDR[63:32]);
  axil.write_ok(REG_TX_SIZE, 32'd4);
  axil.write_ok(REG_RX_BASE_LO, RX_BASE[31:0]);
  axil.write_ok(REG_RX_BASE_HI, RX_BASE[63:32]);
  axil.write_ok(REG_RX_SIZE, 32'd2);
  axil.write_ok(REG_EVENT_BASE_LO, EVENT_BASE[31:0]);
  axil.write_ok(REG_EVENT_BASE_HI, EVENT_BASE[63:32]);
  axil.write_ok(REG_EVENT_SIZE, 32'd6);
  axil.read_ok(REG_RX_BASE_LO, value);
  if (value != RX_BASE[31:0]) tb_error($sformatf("receive ring base reads %08h, %08h written", value, RX_BASE[31:0]));
  axil.read_ok(REG_EVENT_BASE_LO, value);
  if (value != EVENT_BASE[31:0]) tb_error($sformatf("event ring base reads %08h, %08h written", value, EVENT_BASE[31:0]));
  axil.write_ok(REG_DMA_CONTROL, DMA_TX_RING | DMA_RX_RING | DMA_EVENT_RING);
  tx_ring_log2 = 4;
  tx_data_next = TX_DATA_ADDR;
  rx_ring_log2 = 2;
  rx_ring_addr = RX_BASE;
  sb.host_check = 1'b1;

  session_setup(0, 1'b0, 1'b0, 1'b0);
  session_open(0, 32'h7100_0000);
  rx_stream_start(0, peer.conn[0].snd_nxt);
  peer_send(0, host_payload(100, 0));
  host_segment_submit(0, host_payload(200, 0));
  wait_tx_consumed();
  wait_edges(1000);
  rx_collect(1'b1, taken);
  if (taken != 1) tb_error($sformatf("%0d receive entries with the ring at %h, 1 expected", taken, RX_BASE));
  rx_final_check();
  axil.read_ok(REG_EVENT_PROD, value);
  if (value[15:0] < 16'd3) tb_error($sformatf("event producer index %0d, at least 3 records expected", value[15:0]));
  for (int i = 0; i < 2; i++) begin
    bytes_t b;
    event_record_t got;
    string d;
    record = EVENT_BASE + 64'(EVENT_RECORD_BYTES * i);
    for (int k = 0; k < EVENT_RECORD_BYTES; k++) b.push_back(host_mem.peek(record + k));
    got = parse_event_record(b);
    d = event_record_diff(state_record(0, (i == 0) ? TCP_SYN_SENT : TCP_ESTABLISHED), got);
    if (d != "") tb_error($sformatf("event record %0d at %h:%s", i, record, d));
  end
  drain();
  host_final_check();
endtask

// FIN ON THE SYN-ACK

localparam bit [31:0] FIN_ISS[2] = '{32'h7fff_ff00, 32'h80ff_ff00};
localparam bit [31:0] FIN_TSVAL  = 32'd500;

// State records of session s, taken out of the records collected
function automatic void take_state_records(int s, ref bit [3:0] states[$]);
  states.delete();
  for (int i = 0; i < events_got.size(); i++)
    if (events_got[i].kind == EVENT_STATE_CHANGE && events_got[i].session == 8'(s)) begin
      states.push_back(events_got[i].status[3:0]);
      events_got.delete(i);
      i--;
    end
endfunction

// Active open of session s answered by the scapy SYN-ACK that also carries FIN. The handshake ACK
// covers the FIN, the session ends in CLOSE-WAIT without the FIN being sent again, and the host's
// close then ends it.
task automatic syn_ack_fin(int s);
  mst_peer_conn c;
  bytes_t synack, payload;
  parsed_t p, syn;
  bit [31:0] fin_ack, rcv_nxt;
  bit [3:0] states[$];
  int n, taken;
  string what;
  load_release_cases();
  synack = release_case($sformatf("synack_fin_%0d", s));
  p = parse_frame(synack);
  for (int i = 0; i < p.payload_len; i++) payload.push_back(synack[p.payload_start+i]);
  what = $sformatf("session %0d, SYN-ACK with FIN and %0d bytes", s, p.payload_len);
  fin_ack = p.h.seq + 1 + 32'(p.payload_len) + 1;
  c = peer.conn[s];
  c.scripted = 1'b1;
  c.frames_in.delete();

  // the scoreboard's ACK order starts from the peer's ISN, as the SYN carries no ACK
  sb.last_ack[s] = p.h.seq;
  session_command(s, MST_CMD_OPEN, FIN_ISS[s], 1'b1);
  wait_peer_frames(s, 1);
  if (c.frames_in.size() < 1) return;
  syn = parse_frame(c.frames_in[0]);
  if (syn.h.flags != 8'h02 || syn.h.seq != FIN_ISS[s] || !syn.ts_present)
    tb_error($sformatf("%s: SYN flags %02h SEQ %08h timestamps %0b", what, syn.h.flags, syn.h.seq, syn.ts_present));

  rx_stream_start(s, p.h.seq + 1);
  rx_sent[s] = payload;
  peer.send_raw(s, synack, edge_count);
  wait_peer_frames(s, 2);
  expect_segment(s, 1, 8'h10, FIN_ISS[s] + 1, fin_ack, 1'b1, FIN_TSVAL);
  wait_edges(2500);
  expect_state(s, MST_STATE_CLOSE_WAIT, what);
  axil.read_ok(session_reg(s, REG_S_RCV_NXT), rcv_nxt);
  if (rcv_nxt != fin_ack) tb_error($sformatf("%s: RCV.NXT %08h, %08h expected", what, rcv_nxt, fin_ack));
  rx_collect(1'b1, taken);
  rx_final_check();
  if (taken != (p.payload_len > 0 ? 1 : 0)) tb_error($sformatf("%s: %0d receive entries", what, taken));

  // the host closes, the engine's FIN carries the same ACK, and the peer's ACK of it ends the session
  n = c.frames_in.size();
  session_command(s, MST_CMD_CLOSE, 32'd0, 1'b0);
  wait_peer_frames(s, n + 1);
  expect_segment(s, n, 8'h11, FIN_ISS[s] + 1, fin_ack, 1'b1, FIN_TSVAL);
  peer.send_raw(s, release_case($sformatf("fin_last_ack_%0d", s)), edge_count);
  wait_edges(600);
  expect_state(s, MST_STATE_CLOSED, {what, ", after the ACK of the engine's FIN"});

  // state records: SYN-SENT, CLOSE-WAIT (ESTABLISHED may come between), LAST-ACK, CLOSED
  event_collect();
  take_state_records(s, states);
  if (states.size() >= 3 && states[1] == TCP_ESTABLISHED && states[2] == TCP_CLOSE_WAIT) states.delete(1);
  if (states.size() != 4 || states[0] != TCP_SYN_SENT || states[1] != TCP_CLOSE_WAIT || states[2] != TCP_LAST_ACK ||
      states[3] != TCP_CLOSED) begin
    string list;
    list = "";
    foreach (states[i]) list = {list, $sformatf(" %0d", states[i])};
    tb_error($sformatf("%s: state records%s, 2 7 9 0 expected (4 may follow 2)", what, list));
  end
  // any other segment can only be a pure ACK of the FIN
  for (int i = 2; i < c.frames_in.size(); i++)
    if (i != n) begin
      parsed_t q;
      q = parse_frame(c.frames_in[i]);
      if (q.h.flags != 8'h10 || q.h.ack != fin_ack || q.payload_len != 0)
        tb_error($sformatf("%s: segment %0d from the engine has flags %02h ACK %08h and %0d bytes", what, i, q.h.flags,
                           q.h.ack, q.payload_len));
    end
endtask

task automatic test_syn_ack_fin();
  host_init();
  host_timers(391, 1000, 100, 50, 60000);
  axil.write_ok(REG_DELACK_TICKS, 32'd4);
  host_rings_setup(4, 4, 6, DMA_RX_RING | DMA_EVENT_RING);
  host_mem.commit_at_response = 1'b1;
  for (int s = 0; s < 2; s++) begin
    sb.cfg[s].wscale = 4'd7;
    session_setup(s, 1'b0, 1'b1, 1'b0);
  end
  syn_ack_fin(0);
  syn_ack_fin(1);
  events_got.delete();
endtask

// SEGMENT BEHIND AN RST

localparam bit [31:0] BEHIND_ISS = 32'h3000_0000;

int behind_rst_paths[2];   // second segments closed at their verdict, and those whose summary waited

// The peer sends an exact RST on session s and, back to back on the wire, the scapy segment
// 'second'. When the RST closes the session while the second segment's summary waits, the engine
// answers it as a segment with no connection, through the reply limiter. When the session is
// already CLOSED at the second segment's verdict, the parser gives the same reply.
task automatic behind_rst_case(int s, string second, bit limited);
  rx_counts_t first, last;
  int expected[VERDICTS];
  parsed_t resets[$];
  bytes_t frames[$];
  bytes_t f;
  parsed_t p;
  rst_reply_t r;
  int from, want_reply;
  bit waited;
  string what;
  what = $sformatf("session %0d, %s behind an RST%s", s, second, limited ? " with RST_LIMIT 0" : "");
  f = release_case(second);
  p = parse_frame(f);
  r = unmatched_reply(p.h, p.payload_len);
  want_reply = (r.send && !limited) ? 1 : 0;

  sb.seen_frame[s] = 1'b0;
  sb.last_ack[s] = 32'd0;
  session_open(s, BEHIND_ISS + 32'(s) * 32'h0100_0000);
  if (peer.conn[s].snd_nxt != p.h.seq) tb_error($sformatf("%s: peer at SEQ %08h, the case starts at %08h", what,
                                                         peer.conn[s].snd_nxt, p.h.seq));
  wait_edges(300);
  read_rx_counts(first);
  from = sb.kept.size();
  peer.send_raw(s, release_case($sformatf("rst_%0d", s)), edge_count);
  peer.send_raw(s, f, edge_count);
  wait_edges(800);
  sb.session_reset(s, edge_count);
  expect_state(s, MST_STATE_CLOSED, what);
  read_rx_counts(last);
  resets_since(from, resets, frames);

  // Either both segments reached the engine, so the second waited for it, or the RST closed the
  // session before the second one's verdict. Both paths must give the same reply.
  waited = last.verdict[verdict_index("closed")] == first.verdict[verdict_index("closed")];
  behind_rst_paths[waited]++;
  foreach (expected[v]) expected[v] = 0;
  expected[verdict_index("accepted")] = waited ? 2 : 1;
  expected[verdict_index("closed")] = waited ? 0 : 1;
  check_verdicts(what, first, last, expected);

  if (resets.size() != want_reply) tb_error($sformatf("%s: %0d resets sent, %0d expected", what, resets.size(), want_reply));
  else if (want_reply > 0) begin
    check_reset_reply(what, f, resets[0], frames[0]);
    if (resets[0].h.window != 0) tb_error($sformatf("%s: reset window %0d", what, resets[0].h.window));
    if (resets[0].vlan) tb_error($sformatf("%s: reset tagged for an untagged session", what));
  end
  if (last.rst_sent - first.rst_sent != 32'(want_reply))
    tb_error($sformatf("%s: RST_SENT moved by %0d, %0d expected", what, last.rst_sent - first.rst_sent, want_reply));
  if (last.rst_dropped - first.rst_dropped != 32'((r.send && limited) ? 1 : 0))
    tb_error($sformatf("%s: RST_DROPPED moved by %0d, %0d expected", what, last.rst_dropped - first.rst_dropped,
                       (r.send && limited) ? 1 : 0));
  $display("%s: %s, %0d resets sent", what, waited ? "its summary waited for the engine" : "closed at its verdict",
           resets.size());
endtask

// Session 4 takes a 10-byte segment whose ACK field is ISS, one below SND.UNA, and a host abort
// is written 'offset' edges after the peer sent it. The segment is accepted and its payload
// committed when the engine takes it first. When the abort is taken between the segment's verdict
// and its summary, the engine finds the session CLOSED and must answer <SEQ=ISS><CTL=RST>, which
// the abort's own reset (SEQ=ISS+1) cannot be mistaken for. Returns 0 for a segment taken first,
// 1 for one that waited, 2 for one that found the session CLOSED at its verdict.
task automatic behind_abort_case(int offset, output int outcome);
  localparam int S = 4;
  localparam bit [31:0] ISS = 32'h3400_0000;
  rx_counts_t first, last;
  parsed_t resets[$];
  bytes_t frames[$];
  bytes_t payload;
  int from, taken, replies;
  string what;
  sb.seen_frame[S] = 1'b0;
  sb.last_ack[S] = 32'd0;
  session_open(S, ISS);
  wait_edges(300);
  payload = host_payload(10, S);
  rx_stream_start(S, peer.conn[S].snd_nxt);
  rx_sent[S] = payload;
  axil.write_ok(REG_CMD_ARG, 32'd0);
  read_rx_counts(first);
  from = sb.kept.size();
  fork
    peer.send(S, peer.conn[S].snd_nxt, ISS, 8'h18, 16'hffff, payload, 1'b0, edge_count);
    begin
      wait_edges(offset);
      axil.write_ok(REG_CMD, {15'd0, 1'b0, 2'd0, 6'(S), 5'd0, MST_CMD_ABORT});
    end
  join
  wait_edges(800);
  sb.session_reset(S, edge_count);
  rx_collect(1'b1, taken);
  read_rx_counts(last);
  resets_since(from, resets, frames);
  replies = 0;
  foreach (resets[i]) if (resets[i].h.seq == ISS) replies++;
  if (last.verdict[verdict_index("closed")] != first.verdict[verdict_index("closed")]) outcome = 2;
  else if (taken > 0) outcome = 0;
  else outcome = 1;
  what = $sformatf("segment %0d edges before the abort of session %0d", offset, S);
  if (last.verdict[verdict_index("accepted")] - first.verdict[verdict_index("accepted")] != 32'((outcome == 2) ? 0 : 1))
    tb_error($sformatf("%s: accepted counter moved by %0d", what,
                       last.verdict[verdict_index("accepted")] - first.verdict[verdict_index("accepted")]));
  if (outcome == 0) begin
    if (replies != 0) tb_error($sformatf("%s: segment committed, and still %0d resets to it", what, replies));
  end else begin
    parsed_t p;
    int k;
    k = -1;
    foreach (resets[i]) if (resets[i].h.seq == ISS) k = i;
    if (replies != 1)
      tb_error($sformatf("%s: %s, %0d resets with SEQ=SEG.ACK sent, 1 expected", what,
                         (outcome == 1) ? "its summary waited while the abort closed the session" : "closed at its verdict",
                         replies));
    else begin
      bytes_t f;
      f = frames[k];
      if (resets[k].h.flags != 8'h04 || resets[k].payload_len != 0)
        tb_error($sformatf("%s: reply flags %02h with %0d bytes", what, resets[k].h.flags, resets[k].payload_len));
    end
    if (last.rst_sent - first.rst_sent != 32'd1)
      tb_error($sformatf("%s: RST_SENT moved by %0d, 1 expected", what, last.rst_sent - first.rst_sent));
  end
endtask

// The abort moved earlier one edge at a time, from well after the segment's verdict until the
// segment has found the session CLOSED at its verdict a few times in a row
task automatic behind_abort_sweep();
  int outcome, count[3], closed_run;
  host_rings_setup(4, 4, 6, DMA_RX_RING);
  session_setup(4, 1'b0, 1'b0, 1'b0);
  count = '{0, 0, 0};
  closed_run = 0;
  for (int offset = 80; offset >= 0 && closed_run < 4; offset--) begin
    behind_abort_case(offset, outcome);
    count[outcome]++;
    closed_run = (outcome == 2) ? closed_run + 1 : 0;
  end
  $display("abort swept across a segment: %0d taken first, %0d waited for the engine, %0d closed at the verdict", count[0],
           count[1], count[2]);
  if (count[1] == 0) tb_error("no segment's summary waited while the host abort closed its session");
  if (count[0] == 0 || count[2] == 0) tb_error("the abort sweep did not cross the segment's verdict");
endtask

// A data segment with ACK, one without ACK, a FIN without ACK and an RST, each behind an exact RST
// on a session of its own, then the data segment again with the reply limit at 0. A minimum frame
// takes about 10 edges, which can be longer than the engine needs to close the session, so the
// host abort sweep follows, which moves the closing edge across the segment's verdict and must
// find a summary that waited.
task automatic test_segment_behind_rst();
  load_release_cases();
  host_init();
  host_timers(391, 1000, 100, 50, 60000);
  for (int s = 0; s < 4; s++) session_setup(s, 1'b0, 1'b0, 1'b0);
  sb.keep_frames = 1'b1;
  pcs.rx_ipg = 12;
  behind_rst_case(0, "behind_ack_data", 1'b0);
  behind_rst_case(1, "behind_no_ack_data", 1'b0);
  behind_rst_case(2, "behind_rst_ack", 1'b0);
  behind_rst_case(3, "behind_no_ack_fin", 1'b0);
  axil.write_ok(REG_RST_LIMIT, 32'd0);
  behind_rst_case(0, "behind_ack_data", 1'b1);
  axil.write_ok(REG_RST_LIMIT, 32'd200);
  behind_rst_case(1, "behind_no_ack_data", 1'b0);
  $display("measured: segments behind an RST: %0d closed at their verdict, %0d waited for the engine", behind_rst_paths[0],
           behind_rst_paths[1]);
  behind_abort_sweep();
endtask

task automatic run_release(input string name, output bit found);
  found = 1'b1;
  case (name)
    "host_segments_bus_reset": fork test_host_segments_bus_reset(); join
    "ring_base_align":         fork test_ring_base_align(); join
    "syn_ack_fin":             fork test_syn_ack_fin(); join
    "segment_behind_rst":      fork test_segment_behind_rst(); join
    default:                   found = 1'b0;
  endcase
endtask
