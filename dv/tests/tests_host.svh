// DMA REGISTERS
localparam [19:0] REG_DMA_EVENT_DROPS = MST_REG_DMA + 20'h008;
localparam [19:0] REG_TX_BASE_LO      = MST_REG_DMA + 20'h010;
localparam [19:0] REG_TX_BASE_HI      = MST_REG_DMA + 20'h014;
localparam [19:0] REG_TX_SIZE         = MST_REG_DMA + 20'h018;
localparam [19:0] REG_TX_PROD         = MST_REG_DMA + 20'h01c;
localparam [19:0] REG_TX_CONS         = MST_REG_DMA + 20'h020;
localparam [19:0] REG_RX_BASE_LO      = MST_REG_DMA + 20'h030;
localparam [19:0] REG_RX_BASE_HI      = MST_REG_DMA + 20'h034;
localparam [19:0] REG_RX_SIZE         = MST_REG_DMA + 20'h038;
localparam [19:0] REG_RX_PROD         = MST_REG_DMA + 20'h03c;
localparam [19:0] REG_RX_CONS         = MST_REG_DMA + 20'h040;

localparam [31:0] DMA_TX_RING         = 32'd1;
localparam [31:0] DMA_RX_RING         = 32'd2;
localparam [31:0] DMA_EVENT_RING      = 32'd4;
localparam [31:0] DMA_ST_EVENT_DROP   = 32'd1;
localparam [31:0] DMA_ST_TX_ERROR     = 32'd2;
localparam [31:0] DMA_ST_QUIET        = 32'd4;
localparam [31:0] DMA_ST_WRITE_ERROR  = 32'd8;
localparam [31:0] IRQ_RX_RING         = 32'd1;
localparam [31:0] IRQ_EVENT_RING      = 32'd2;
localparam [31:0] IRQ_DMA_ERROR       = 32'd4;

// TCP states in the numbering of the session state register
localparam [3:0] TCP_CLOSED           = 4'd0;
localparam [3:0] TCP_SYN_SENT         = 4'd2;
localparam [3:0] TCP_ESTABLISHED      = 4'd4;
localparam [3:0] TCP_FIN_WAIT_1       = 4'd5;
localparam [3:0] TCP_CLOSE_WAIT       = 4'd7;
localparam [3:0] TCP_LAST_ACK         = 4'd9;
localparam [3:0] TCP_TIME_WAIT        = 4'd10;

// HOST MEMORY LAYOUT
localparam bit [63:0] TX_RING_ADDR    = 64'h0000_0001_0000_0000;
localparam bit [63:0] TX_DATA_ADDR    = 64'h0000_0001_0010_0000;
localparam int        TX_DATA_BYTES   = 1 << 20;
localparam bit [63:0] RX_RING_ADDR    = 64'h0000_0002_0000_0000;
localparam bit [63:0] EVENT_RING_ADDR = 64'h0000_0003_0000_0000;

// HOST SOFTWARE STATE
typedef struct {
  int        session;
  bit [15:0] index;
  bit        error;    // descriptor refused or payload read failed
} tx_done_t;

int            tx_ring_log2;
bit [15:0]     tx_prod;
bit [63:0]     tx_data_next;
tx_done_t      tx_done_expected[$];
int            host_segments_submitted;
int            host_bytes_submitted;

int            rx_ring_log2;
bit [63:0]     rx_ring_addr = RX_RING_ADDR;
bit [15:0]     rx_cons;
bytes_t        rx_sent[64];          // peer payload since the open, from rx_seq_base
bit [31:0]     rx_seq_base[64];
bit [31:0]     rx_next_seq[64];
int            rx_entries;
int            rx_bytes;
bit            rx_overlap_ok;        // an entry cut by rst_bus may be delivered again

int            event_ring_log2;
bit [15:0]     event_cons;
event_record_t events_got[$];
event_record_t states_expected[$];
int            events_checked;

// Timestamps count edges from the last edge on which the engine's reset is high
longint        time_base;

always @(posedge clk) if (engine_rst) time_base <= edge_count + 1;

// RING SET-UP

task automatic host_rings_setup(int tx_log2, int rx_log2, int event_log2, bit [31:0] enable);
  tx_ring_log2 = tx_log2;
  rx_ring_log2 = rx_log2;
  event_ring_log2 = event_log2;
  tx_prod = 0;
  rx_cons = 0;
  event_cons = 0;
  tx_data_next = TX_DATA_ADDR;
  axil.write_ok(REG_TX_BASE_LO, TX_RING_ADDR[31:0]);
  axil.write_ok(REG_TX_BASE_HI, TX_RING_ADDR[63:32]);
  axil.write_ok(REG_TX_SIZE, tx_log2);
  axil.write_ok(REG_RX_BASE_LO, rx_ring_addr[31:0]);
  axil.write_ok(REG_RX_BASE_HI, rx_ring_addr[63:32]);
  axil.write_ok(REG_RX_SIZE, rx_log2);
  axil.write_ok(REG_EVENT_BASE_LO, EVENT_RING_ADDR[31:0]);
  axil.write_ok(REG_EVENT_BASE_HI, EVENT_RING_ADDR[63:32]);
  axil.write_ok(REG_EVENT_SIZE, event_log2);
  axil.write_ok(REG_DMA_CONTROL, enable);
  sb.host_check = 1'b1;
  sb.keep_judged = 1'b1;
endtask

// Sessions opened with the event ring running, each giving two state records
task automatic host_sessions(int n, bit speculative, bit [31:0] iss_base, bit vary_options = 1'b1);
  setup_sessions(n, speculative, iss_base, vary_options);
  for (int s = 0; s < n; s++) expect_open_records(s);
endtask

function automatic void expect_open_records(int s);
  states_expected.push_back(state_record(s, TCP_SYN_SENT));
  states_expected.push_back(state_record(s, TCP_ESTABLISHED));
  rx_seq_base[s] = peer.conn[s].snd_nxt;
  rx_next_seq[s] = peer.conn[s].snd_nxt;
  rx_sent[s] = {};
endfunction

// HOST SEGMENTS

// Payload whose length avoids every standard template length, so no host segment can pass for an order
function automatic bytes_t host_payload(int length, int session);
  bytes_t b;
  if (length == 6 || length == 48 || length == 64) length++;
  for (int i = 0; i < length; i++) b.push_back(8'($urandom_range(255)));
  if (length > 0) b[0] = 8'(session);
  return b;
endfunction

task automatic tx_ring_space();
  bit [31:0] cons;
  repeat (4000) begin
    axil.read_ok(REG_TX_CONS, cons);
    if (16'(tx_prod - cons[15:0]) < (16'd1 << tx_ring_log2)) return;
    wait_edges(20);
  end
  tb_error($sformatf("transmit ring stayed full, producer %0d", tx_prod));
endtask

// Payload in a 16-byte aligned buffer, descriptor in the next ring entry, then the doorbell.
// A segment that must be refused is not queued for the wire.
task automatic host_segment_submit(int s, bytes_t payload, bit [7:0] flags = 8'h08, bit refused = 1'b0,
                                   bit [63:0] address = 0, bit ring_doorbell = 1'b1);
  bytes_t d;
  bit [63:0] entry;
  host_segment_t h;
  tx_done_t done;
  tx_ring_space();
  if (address == 0) begin
    if (tx_data_next + payload.size() + 16 > TX_DATA_ADDR + TX_DATA_BYTES) tx_data_next = TX_DATA_ADDR;
    address = tx_data_next;
    tx_data_next += 64'((payload.size() + 15) / 16 * 16);
  end
  foreach (payload[i]) host_mem.poke(address + i, payload[i]);
  d = tx_descriptor(address, payload.size(), s, flags);
  entry = TX_RING_ADDR + 64'(TX_DESCRIPTOR_BYTES) * (tx_prod & ((16'd1 << tx_ring_log2) - 1));
  foreach (d[i]) host_mem.poke(entry + i, d[i]);
  if (!refused) begin
    h.payload = payload;
    h.flags = flags;
    sb.host_queue[s].push_back(h);
    host_segments_submitted++;
    host_bytes_submitted += payload.size();
  end
  done.session = s;
  done.index = tx_prod;
  done.error = refused;
  tx_done_expected.push_back(done);
  tx_prod++;
  if (ring_doorbell) axil.write_ok(REG_TX_PROD, {16'd0, tx_prod});
endtask

task automatic wait_tx_consumed(int timeout = 40000);
  bit [31:0] cons;
  repeat (timeout / 40) begin
    axil.read_ok(REG_TX_CONS, cons);
    if (cons[15:0] == tx_prod) return;
    wait_edges(40);
  end
  tb_error($sformatf("transmit consumer index %0d, producer %0d", cons, tx_prod));
endtask

// RECEIVE RING

function automatic void peer_send(int s, bytes_t payload);
  foreach (payload[i]) rx_sent[s].push_back(payload[i]);
  peer.send_data(s, payload, edge_count);
endfunction

// Takes every entry up to the producer index, checks it against the peer's stream, and returns
// the entries to the DMA unless held
task automatic rx_collect(bit give_back = 1'b1, output int taken);
  bit [31:0] prod;
  taken = 0;
  axil.read_ok(REG_RX_PROD, prod);
  while (rx_cons != prod[15:0]) begin
    rx_check_entry(rx_ring_addr + 64'(RX_ENTRY_BYTES) * (rx_cons & ((16'd1 << rx_ring_log2) - 1)));
    rx_cons++;
    taken++;
  end
  if (give_back && taken > 0) axil.write_ok(REG_RX_CONS, {16'd0, rx_cons});
endtask

task automatic rx_give_back();
  axil.write_ok(REG_RX_CONS, {16'd0, rx_cons});
endtask

function automatic void rx_check_entry(bit [63:0] entry);
  int length, s;
  bit [31:0] seq, offset;
  length = {host_mem.peek(entry + 1), host_mem.peek(entry)};
  s = host_mem.peek(entry + 2);
  if (host_mem.peek(entry + 3) != 8'h00) tb_error($sformatf("receive entry at %h: flags %02h", entry, host_mem.peek(entry + 3)));
  for (int i = 0; i < 4; i++) seq[8*i+:8] = host_mem.peek(entry + 4 + i);
  rx_entries++;
  rx_bytes += length;
  if (s >= 64 || length == 0 || length > RX_ENTRY_BYTES - RX_HEADER_BYTES) begin
    tb_error($sformatf("receive entry at %h: session %0d length %0d", entry, s, length));
    return;
  end
  if (seq != rx_next_seq[s] && !(rx_overlap_ok && seq_lt(seq, rx_next_seq[s])))
    tb_error($sformatf("session %0d: receive entry starts at SEQ %08h, %08h expected", s, seq, rx_next_seq[s]));
  offset = seq - rx_seq_base[s];
  for (int i = 0; i < length; i++)
    if (offset + i >= rx_sent[s].size() || host_mem.peek(entry + 16 + i) != rx_sent[s][offset+i]) begin
      tb_error($sformatf("session %0d: receive entry byte %0d at SEQ %08h differs from what the peer sent", s, i, seq + i));
      break;
    end
  if (seq_gt(seq + length, rx_next_seq[s])) rx_next_seq[s] = seq + length;
endfunction

// Every byte the peer sent has reached the ring
function automatic void rx_final_check();
  foreach (rx_sent[s])
    if (rx_next_seq[s] - rx_seq_base[s] != rx_sent[s].size())
      tb_error($sformatf("session %0d: %0d of %0d received bytes reached the host", s, rx_next_seq[s] - rx_seq_base[s],
                         rx_sent[s].size()));
endfunction

// EVENT RING

task automatic event_collect();
  bit [31:0] prod;
  bytes_t b;
  bit [63:0] entry;
  axil.read_ok(REG_EVENT_PROD, prod);
  if (prod[15:0] == event_cons) return;
  while (event_cons != prod[15:0]) begin
    entry = EVENT_RING_ADDR + 64'(EVENT_RECORD_BYTES) * (event_cons & ((16'd1 << event_ring_log2) - 1));
    b = {};
    for (int i = 0; i < EVENT_RECORD_BYTES; i++) b.push_back(host_mem.peek(entry + i));
    events_got.push_back(parse_event_record(b));
    event_cons++;
  end
  axil.write_ok(REG_EVENT_CONS, {16'd0, event_cons});
endtask

// Records against the model: order records by order id, state changes in order per session,
// completions in ring order. A completion's status code is not given by the specification, so a
// good one must read 0 and a refused one anything else.
task automatic event_check();
  event_record_t want, got, orders[int], states[64][$], done[$];
  int order_records;
  string d;
  event_collect();
  foreach (sb.judged[i]) orders[sb.judged[i].order.order_id] = order_record(sb.judged[i].order, sb.judged[i].status.code, time_base);
  foreach (events_got[i]) begin
    got = events_got[i];
    case (got.kind)
      EVENT_ORDER: begin
        order_records++;
        if (!orders.exists(got.index)) tb_error($sformatf("order record for order id %0d, which the model did not judge", got.index));
        else begin
          d = event_record_diff(orders[got.index], got);
          if (d != "") tb_error($sformatf("order record of order id %0d:%s", got.index, d));
          orders.delete(got.index);
        end
      end
      EVENT_STATE_CHANGE: states[got.session % 64].push_back(got);
      EVENT_TX_DONE: done.push_back(got);
      default: tb_error($sformatf("event record of type %0d", got.kind));
    endcase
  end
  if (INSTR_EN != 0)
    foreach (orders[id]) tb_error($sformatf("no order record for order id %0d (status %0d)", id, orders[id].status));
  else if (order_records != 0) tb_error($sformatf("%0d order records without instrumentation", order_records));

  foreach (states_expected[i]) begin
    want = states_expected[i];
    if (states[want.session].size() == 0) begin
      tb_error($sformatf("session %0d: no record of the change to state %0d", want.session, want.status));
      continue;
    end
    got = states[want.session].pop_front();
    d = event_record_diff(want, got);
    if (d != "") tb_error($sformatf("session %0d state record:%s", want.session, d));
  end
  foreach (states[s]) if (states[s].size() > 0) tb_error($sformatf("session %0d: %0d state records more than expected, first to state %0d",
                                                               s, states[s].size(), states[s][0].status));

  foreach (tx_done_expected[i]) begin
    if (i >= done.size()) begin
      tb_error($sformatf("%0d transmit completions, %0d expected", done.size(), tx_done_expected.size()));
      break;
    end
    // a session number outside the block has no defined place in the record's session byte
    want = tx_done_record(tx_done_expected[i].session, tx_done_expected[i].index, 8'd0);
    if (want.session >= 64) want.session = done[i].session;
    d = event_record_diff(want, done[i], 1'b0);
    if (tx_done_expected[i].error == (done[i].status == 0))
      d = {d, $sformatf(" status %0d for a %s descriptor", done[i].status, tx_done_expected[i].error ? "refused" : "good")};
    if (d != "") tb_error($sformatf("transmit completion %0d:%s", i, d));
  end
  if (done.size() > tx_done_expected.size()) tb_error($sformatf("%0d transmit completions, %0d expected", done.size(), tx_done_expected.size()));
  events_checked += events_got.size();
  $display("event ring: %0d records checked (%0d order, %0d completions)", events_got.size(), order_records, done.size());
  events_got.delete();
  tx_done_expected.delete();
  states_expected.delete();
  sb.judged.delete();
endtask

// Every submitted host segment has left
function automatic void host_final_check();
  foreach (sb.host_queue[s])
    if (sb.host_queue[s].size() > 0) tb_error($sformatf("session %0d: %0d host segments never sent", s, sb.host_queue[s].size()));
endfunction

// H2C SEGMENTS INTERLEAVED WITH ORDERS

task automatic test_host_h2c();
  mst_strat_beat last;
  mst_wire_frame w;
  longint latency, worst;
  bit lane4;
  host_rings_setup(4, 4, 10, DMA_TX_RING | DMA_EVENT_RING);
  host_sessions(4, 1'b1, 32'ha000_0000);

  // Orders wait 100 edges after the last open unless +EARLY_ORDERS is given. An order armed about
  // 20 edges after the handshake has been seen to leave without the negotiated timestamp option.
  if (!$test$plusargs("EARLY_ORDERS")) wait_edges(100);

  // host segments on every session, orders on the same and the other sessions
  fork
    for (int k = 0; k < 32; k++) begin
      host_segment_submit(k % 4, host_payload($urandom_range(1, 1400), k % 4), (k % 3 == 0) ? 8'h00 : 8'h08);
      wait_edges($urandom_range(0, 80));
    end
    for (int k = 0; k < 64; k++) begin
      wait_tag_free(2'(k % 4));
      send_order(2'(k % 4), (k * 3) % 4, (k % 2) ? TMPL_BIN_BAL : TMPL_MIN, last);
      if (k % 5 == 0) wait_edges($urandom_range(0, 30));
    end
  join
  wait_tx_consumed();
  drain();

  // session 3 closed by its peer window while orders go out on the others
  peer.set_window(3, 16'd0, edge_count);
  wait_edges(200);
  host_segment_submit(3, host_payload(300, 3));
  worst = -1;
  for (int k = 0; k < 24; k++) begin
    probe_start(k % 3, (k % 2) ? TMPL_BIN_BAL : TMPL_MIN, latency, lane4);
    if (latency > worst) worst = latency;
  end
  $display("measured: arm to start word %0d edges beside a window-blocked host segment", worst);
  if (worst < 0 || worst > 3) tb_error($sformatf("arm to start word %0d edges beside a blocked host segment", worst));
  if (sb.host_queue[3].size() != 1) tb_error("host segment sent into a closed window");
  peer.set_window(3, 16'hffff, edge_count);
  wait_tx_consumed();
  drain();
  host_final_check();
  event_check();
endtask

// A host segment waits for a short window. The peer answers the first probe with the same
// window, and the update that opens the window is lost. The segment must be reported again, so a
// second probe follows the answer by RTO_INIT ticks and its answer lets the segment leave. The
// peer scales its window by 2^7, so a field of 1 gives 128 bytes against 300.
task automatic test_host_persist_short();
  localparam int TICK = 100;
  localparam int BASE = 10;
  longint gap;
  int sent;
  host_rings_setup(4, 4, 10, DMA_TX_RING | DMA_EVENT_RING);
  host_sessions(1, 1'b0, 32'ha100_0000, 1'b0);
  host_timers(TICK, 1000, BASE, 5, 40);
  peer.set_window(0, 16'd1, edge_count);
  wait_edges(200);
  sent = sb.host_frames;
  peer.conn[0].probe_edges.delete();
  host_segment_submit(0, host_payload(300, 0));
  repeat (4 * BASE * TICK) begin
    if (peer.conn[0].probe_edges.size() > 0) break;
    @(negedge clk);
  end
  if (peer.conn[0].probe_edges.size() == 0) tb_error("no window probe into the short window");

  peer.drop_window_updates = 1'b1;
  peer.set_window(0, 16'hffff, edge_count);
  peer.drop_window_updates = 1'b0;
  repeat (12000) begin
    if (sb.host_frames != sent) break;
    @(negedge clk);
  end
  if (peer.conn[0].probe_edges.size() < 2) begin
    tb_error($sformatf("%0d window probes in all, the persist timer did not restart", peer.conn[0].probe_edges.size()));
  end else begin
    gap = peer.conn[0].probe_edges[1] - peer.conn[0].probe_edges[0];
    $display("measured: second probe %0d edges after the first, model %0d ticks", gap, BASE);
    if (gap < (BASE - 1) * TICK || gap > (BASE + 1) * TICK + 120)
      tb_error($sformatf("second probe %0d edges after the first, %0d ticks expected", gap, BASE));
  end
  if (sb.host_frames != sent + 1) tb_error("host segment did not leave after the second probe");
  wait_tx_consumed();
  drain();
  host_final_check();
endtask

// SUSTAINED ORDERS BESIDE HOST SEGMENTS

function automatic int frame_session(mst_wire_frame w);
  parsed_t p;
  p = parse_frame(w.without_fcs());
  return p.ok ? sb.session_of(p) : -1;
endfunction

// Orders of 64-byte frames on session 0, aimed at one per 10.5 words, while host segments wait on
// sessions 1 to 3. An arm is offered on its aimed edge, or once its tag is free if that is later.
task automatic sustained_beside_host(int orders, int starve_limit);
  mst_strat_beat arms[$];
  mst_strat_beat b;
  mst_wire_frame w;
  longint base, first_start, last_start, at;
  int sent, run, longest_run, host_frames, host_bytes, order_starts, s, rejected, overtakes, next_order, slot_takes;
  bit stream_done;
  mst_wire_frame frames[$], order_frames[$];
  axil.write_ok(REG_STARVE_LIMIT, starve_limit);
  drain(100);
  pcs.tx_starts.delete();
  sent = sb.order_frames;
  rejected = 0;
  for (int code = MST_ST_REJ_TAG; code <= MST_ST_PROTOCOL; code++) rejected += sb.outcome_count[code];
  stream_done = 1'b0;

  // keep the transmit ring full until the last order has gone
  for (int k = 0; k < 8; k++) host_segment_submit(1 + k % 3, host_payload($urandom_range(100, 600), 1 + k % 3));
  fork
    begin
      int k;
      k = 0;
      while (!stream_done) begin
        host_segment_submit(1 + k % 3, host_payload($urandom_range(100, 600), 1 + k % 3));
        k++;
      end
    end
    begin
      wait_edges(200);
      base = edge_count + 4;
      for (int k = 0; k < orders; k++) begin
        at = base + (21 * k) / 2;
        while (sb.open_order[k % 4] != null || tag_in_driver(2'(k % 4))) @(negedge clk);
        if (at < edge_count + 2) at = edge_count + 2;
        arms.push_back(arm(2'(k % 4), 0, TMPL_MIN, at));
        b = field(2'(k % 4), 0, 0, 64'(k), at + 1, 1'b1);
      end
      wait_beat(b);
      wait_tag_free(2'((orders - 1) % 4));
      stream_done = 1'b1;
    end
  join
  wait_tx_consumed();
  drain();

  // order runs between host frames, and both rates over the order stream
  frames = pcs.tx_starts;
  first_start = -1;
  last_start = -1;
  run = 0;
  longest_run = 0;
  host_frames = 0;
  host_bytes = 0;
  order_starts = 0;
  while (pcs.tx_starts.size() > 0) begin
    w = pcs.tx_starts.pop_front();
    s = frame_session(w);
    if (s == 0 && w.data.size() <= 68) begin
      if (first_start < 0) first_start = w.start_edge;
      last_start = w.start_edge;
      order_starts++;
      run++;
      if (run > longest_run) longest_run = run;
    end else if (s > 0 && first_start >= 0 && order_starts < orders) begin
      parsed_t p;
      p = parse_frame(w.without_fcs());
      host_frames++;
      host_bytes += p.payload_len;
      run = 0;
    end
  end
  // A host frame overtakes an order when the order was armed and its predecessor had ended at
  // least 8 edges before the host frame started, yet the order started after it.
  foreach (frames[i]) if (frame_session(frames[i]) == 0 && frames[i].data.size() <= 68) order_frames.push_back(frames[i]);
  overtakes = 0;
  slot_takes = 0;
  run = 0;
  next_order = 0;
  foreach (frames[i]) begin
    s = frame_session(frames[i]);
    if (s == 0 && frames[i].data.size() <= 68) begin
      run++;
      next_order++;
    end else if (s > 0 && next_order > 0 && next_order < orders && next_order < order_frames.size()) begin
      if (arms[next_order].accepted_edge + 8 <= frames[i].start_edge &&
          order_frames[next_order-1].end_edge + 8 <= frames[i].start_edge && (starve_limit == 0 || run < starve_limit)) begin
        if (overtakes == 0)
          $display("host frame on edge %0d went before order %0d (armed on %0d) after a run of %0d orders", frames[i].start_edge,
                   next_order, arms[next_order].accepted_edge, run);
        overtakes++;
      end else if (arms[next_order].accepted_edge < frames[i].start_edge) slot_takes++;
      run = 0;
    end
  end

  if (order_starts > 1) begin
    $display("measured: STARVE_LIMIT %0d: %0d orders in %0d edges, %0.2f edges per order beside host segments",
             starve_limit, order_starts, last_start - first_start, real'(last_start - first_start) / (order_starts - 1));
    $display("measured: STARVE_LIMIT %0d: %0d host frames with %0d payload bytes in the same span, %0.2f Gb/s",
             starve_limit, host_frames, host_bytes, 8.0 * host_bytes / (2.56 * (last_start - first_start)));
    $display("measured: STARVE_LIMIT %0d: longest run of order frames between host frames %0d", starve_limit, longest_run);
  end

  // no arm lost, and the guard lets a host frame through after the limit
  foreach (arms[k])
    if (arms[k].accepted_edge != arms[k].at_edge) begin
      tb_error($sformatf("arm %0d accepted on edge %0d, offered on %0d", k, arms[k].accepted_edge, arms[k].at_edge));
      break;
    end
  if (sb.order_frames - sent != orders) tb_error($sformatf("%0d of %0d orders sent", sb.order_frames - sent, orders));
  for (int code = MST_ST_REJ_TAG; code <= MST_ST_PROTOCOL; code++) rejected -= sb.outcome_count[code];
  if (rejected != 0) tb_error($sformatf("%0d arms refused beside host segments", -rejected));
  $display("measured: STARVE_LIMIT %0d: %0d host frames went before a waiting order", starve_limit, overtakes);
  $display("measured: STARVE_LIMIT %0d: %0d host frames took the slot after an order while the next order was armed",
           starve_limit, slot_takes);
  if (overtakes > 0) tb_error($sformatf("%0d host frames went before a waiting order, STARVE_LIMIT %0d", overtakes, starve_limit));
  if (starve_limit > 0 && longest_run > starve_limit)
    tb_error($sformatf("%0d order frames in a row while host segments waited, STARVE_LIMIT %0d", longest_run, starve_limit));
  if (starve_limit > 0 && host_frames == 0) tb_error("no host frame went during the order stream");
endtask

task automatic test_host_sustained();
  host_rings_setup(4, 4, 10, DMA_TX_RING | DMA_EVENT_RING);
  host_sessions(4, 1'b1, 32'hb000_0000);
  wait_edges(100);
  sustained_beside_host(200, 16);
  sustained_beside_host(200, 0);
  host_final_check();
  event_check();
endtask

// ADVERTISED WINDOW AGAINST THE MODEL

mst_rx_window rx_window[64];
bit [31:0]    rx_shown_edge[64];    // right edge of the last ACK
bit           rx_shown_valid[64];
int           rx_window_acks[64];   // ACKs judged
int           rx_pure_acks[64];     // ACKs without payload since the count was cleared

// Every good ACK of a modelled session that the scoreboard kept, in wire order
function automatic void window_check_frames();
  foreach (sb.kept[i]) begin
    bytes_t f;
    parsed_t p;
    int s;
    bit syn;
    bit [15:0] want;
    bit [31:0] shown;
    if (sb.kept[i].status != FRAME_GOOD) continue;
    f = sb.kept[i].without_fcs();
    p = parse_frame(f);
    if (!p.ok) continue;
    s = sb.session_of(p);
    if (s < 0 || rx_window[s] == null || !p.h.flags[MST_TCP_ACK] || p.h.flags[MST_TCP_RST]) continue;
    syn = p.h.flags[MST_TCP_SYN];
    want = syn ? rx_window[s].syn_window(p.h.ack) : rx_window[s].ack_window(p.h.ack);
    if (p.h.window != want)
      tb_error($sformatf("session %0d: %s at RCV.NXT %08h carries window %0d, model %0d (R - R.adv before it %0d, threshold %0d)",
                         s, syn ? "SYN-ACK" : "ACK", p.h.ack, p.h.window, want,
                         int'(rx_window[s].right_edge() - rx_window[s].right_adv), rx_window[s].threshold()));
    shown = p.h.ack + ({16'd0, p.h.window} << (syn ? 0 : rx_window[s].scale));
    if (rx_shown_valid[s] && seq_lt(shown, rx_shown_edge[s]))
      tb_error($sformatf("session %0d: right edge moved left from %08h to %08h", s, rx_shown_edge[s], shown));
    rx_shown_edge[s] = shown;
    rx_shown_valid[s] = 1'b1;
    rx_window_acks[s]++;
    if (!syn && p.payload_len == 0) rx_pure_acks[s]++;
  end
  sb.kept.delete();
endfunction

// The scripted peer completes a passive handshake and then runs on its own
function automatic void peer_take_over(int s, bit [31:0] iss, bit [31:0] peer_next);
  mst_peer_conn c;
  c = peer.conn[s];
  c.irs = iss;
  c.rcv_nxt = iss + 1;
  c.snd_nxt = peer_next;
  c.snd_una = peer_next;
  c.ts_on = 1'b0;
  c.stream.delete();
  c.held.delete();
  c.stream_len = 0;
  c.scripted = 1'b0;
  c.state = PEER_ESTABLISHED;
  peer.send_ack(s, edge_count);
endfunction

// RECEIVE RING

// Every ACK of the session so far against the receive window model, whose space must agree with
// the bytes that the test has not returned
task automatic check_rx_window(int s, int uncredited, string when);
  int judged;
  judged = rx_window_acks[s];
  window_check_frames();
  if (rx_window[s].available(peer.conn[s].snd_nxt) != 65536 - uncredited)
    tb_error($sformatf("session %0d %s: model space %0d with %0d bytes not returned", s, when,
                       rx_window[s].available(peer.conn[s].snd_nxt), uncredited));
  $display("session %0d %s: %0d ACKs judged against the window model", s, when, rx_window_acks[s] - judged);
endtask

task automatic credit_return(int s, int bytes);
  window_check_frames();
  rx_window[s].credit(bytes);
  session_command(s, MST_CMD_CREDIT, bytes, 1'b0);
endtask

// A lone in-order segment is acknowledged by the delayed ACK, up to DELACK_TICKS ticks and a
// timer scan after it
task automatic wait_delayed_ack(int delack_ticks);
  bit [31:0] tick_cycles;
  axil.read_ok(REG_TICK_CYCLES, tick_cycles);
  wait_edges(delack_ticks * int'(tick_cycles) + 64 + 200);
endtask

task automatic test_host_c2h();
  int taken, held, uncredited, total;
  bit [31:0] prod, rcv_nxt;
  bytes_t b;
  host_rings_setup(4, 2, 10, DMA_RX_RING | DMA_EVENT_RING);
  sb.keep_frames = 1'b1;
  rx_window[0] = new(65536, 0, sb.cfg[0].mss);
  rx_window[0].base = peer.conn[0].iss + 1;
  rx_window[0].right_adv = rx_window[0].base + 32'd65535;
  host_sessions(2, 1'b0, 32'hc000_0000);
  axil.write_ok(REG_DELACK_TICKS, 32'd4);
  wait_edges(100);
  uncredited = 0;

  // segments of every size on both sessions through a ring of four entries, wrapping four times
  for (int k = 0; k < 16; k++) begin
    int s, length;
    s = k % 2;
    length = (k == 0) ? 1 : (k == 1) ? 1460 : $urandom_range(1, 1460);
    b = {};
    for (int i = 0; i < length; i++) b.push_back(8'($urandom_range(255)));
    peer_send(s, b);
    if (s == 0) uncredited += length;
    wait_edges($urandom_range(20, 400));
    rx_collect(1'b1, taken);
  end
  repeat (40) begin
    wait_edges(100);
    rx_collect(1'b1, taken);
  end
  rx_final_check();
  $display("receive ring: %0d entries and %0d bytes checked after the wrap", rx_entries, rx_bytes);
  check_rx_window(0, uncredited, "after the first segments");

  // a burst of 24 small segments while software keeps the four entries
  total = rx_entries;
  for (int k = 0; k < 24; k++) begin
    b = {};
    for (int i = 0; i < 20; i++) b.push_back(8'(k * 20 + i));
    peer_send(0, b);
    uncredited += 20;
    wait_edges(12);
  end
  wait_edges(600);
  axil.read_ok(REG_RX_PROD, prod);
  held = 16'(prod[15:0] - rx_cons);
  if (held != 4) tb_error($sformatf("%0d entries filled in a ring of four", held));
  axil.read_ok(session_reg(0, REG_S_RCV_NXT), rcv_nxt);
  if (rcv_nxt != peer.conn[0].snd_nxt) tb_error($sformatf("RCV.NXT %08h with the ring full, peer sent up to %08h", rcv_nxt,
                                                         peer.conn[0].snd_nxt));
  if (peer.conn[0].snd_una != peer.conn[0].snd_nxt) tb_error("burst not acknowledged while the ring was full");
  check_rx_window(0, uncredited, "with the ring full");

  // delivery resumes as entries are returned
  repeat (40) begin
    rx_collect(1'b1, taken);
    wait_edges(100);
  end
  rx_final_check();
  if (rx_entries - total != 24) tb_error($sformatf("%0d entries after the burst, 24 expected", rx_entries - total));

  // half the credit reaches the threshold of one MSS, so a window update follows
  credit_return(0, uncredited / 2);
  uncredited -= uncredited / 2;
  wait_edges(200);
  peer_send(0, host_payload(1, 0));
  uncredited += 1;
  wait_delayed_ack(4);
  rx_collect(1'b1, taken);
  check_rx_window(0, uncredited, "after half the credit");

  // the window closed to below one MSS, then the credit makes the engine announce it
  while (uncredited < 65536 - 1000) begin
    int length;
    length = (65536 - 1000 - uncredited > 1460) ? 1460 : 65536 - 1000 - uncredited;
    peer_send(0, host_payload(length, 0));
    uncredited += length;
    wait_edges(300);
    rx_collect(1'b1, taken);
  end
  wait_delayed_ack(4);
  rx_collect(1'b1, taken);
  rx_final_check();
  check_rx_window(0, uncredited, "below one MSS");
  credit_return(0, uncredited);
  uncredited = 0;
  wait_edges(400);
  check_rx_window(0, uncredited, "after the credit");
  event_check();
endtask

// EVENT RECORDS AND INTERRUPT

task automatic check_irq(bit expected, string when);
  wait_edges(4);
  if (irq !== expected) tb_error($sformatf("irq is %b %s", irq, when));
endtask

task automatic irq_status(output bit [31:0] value);
  axil.read_ok(REG_IRQ_STATUS, value);
endtask

// One cause seen through the mask, then cleared once its condition is gone
task automatic irq_cause_check(bit [31:0] cause, string name);
  bit [31:0] status;
  irq_status(status);
  if ((status & cause) == 0) tb_error($sformatf("IRQ_STATUS %08h lacks the %s cause", status, name));
  axil.write_ok(REG_IRQ_MASK, 32'd0);
  check_irq(1'b0, $sformatf("with the %s cause masked", name));
  axil.write_ok(REG_IRQ_MASK, cause);
  check_irq(1'b1, $sformatf("with the %s cause unmasked", name));
endtask

task automatic irq_clear_check(bit [31:0] cause, string name);
  bit [31:0] status;
  axil.write_ok(REG_IRQ_STATUS, cause);
  check_irq(1'b0, $sformatf("after the %s cause was cleared", name));
  irq_status(status);
  if ((status & cause) != 0) tb_error($sformatf("IRQ_STATUS %08h keeps the %s cause after its clear", status, name));
  axil.write_ok(REG_IRQ_MASK, 32'd0);
endtask

task automatic test_host_events();
  mst_strat_beat b, last;
  bit [31:0] value, drops_before, drops_after;
  int taken, records, matched;
  event_record_t orders[int];
  host_rings_setup(3, 3, 6, DMA_TX_RING | DMA_RX_RING | DMA_EVENT_RING);
  setup_sessions(3, 1'b0, 32'hd000_0000, 1'b1);
  for (int s = 0; s < 3; s++) expect_open_records(s);
  axil.write_ok(REG_DELACK_TICKS, 32'd4);
  wait_edges(100);

  // event ring cause: six state records wait in the ring
  check_irq(1'b0, "with every cause masked");
  irq_cause_check(IRQ_EVENT_RING, "event ring");
  event_collect();
  irq_clear_check(IRQ_EVENT_RING, "event ring");

  // order records of every outcome on session 0
  send_order(2'd0, 0, TMPL_MIN, last);
  wait_tag_free(2'd0);
  b = arm(2'd1, 0, TMPL_BIN);
  b = field(2'd1, 0, 0, 64'd5);
  b = ctrl(2'd1, 0, 1'b0, 1'b1);
  wait_tag_free(2'd1);
  b = arm(2'd2, 0, TMPL_BIN, 0, 1'b1);
  wait_tag_free(2'd2);
  b = arm(2'd3, 0, TMPL_MIN);
  b = field(2'd3, 0, 0, 64'h0000_0000_8000_0000, 0, 1'b1);
  wait_tag_free(2'd3);
  send_order(2'd0, 0, TMPL_FIX, last);
  wait_tag_free(2'd0);

  // an open order ends with the host abort of its session
  b = arm(2'd1, 2, TMPL_BIN);
  wait_beat(b);
  wait_edges(20);
  session_command(2, MST_CMD_ABORT, 32'd0, 1'b0);
  sb.session_reset(2, edge_count);
  states_expected.push_back(state_record(2, TCP_CLOSED));
  wait_tag_free(2'd1);

  // the peer closes session 1 first
  peer.send_fin(1, edge_count);
  wait_edges(400);
  states_expected.push_back(state_record(1, TCP_CLOSE_WAIT));
  session_close(1);
  states_expected.push_back(state_record(1, TCP_LAST_ACK));
  states_expected.push_back(state_record(1, TCP_CLOSED));

  // completions, good and refused, and the DMA error cause
  host_segment_submit(0, host_payload(200, 0));
  host_segment_submit(0, host_payload(0, 0), 8'h08, 1'b1);
  host_segment_submit(0, host_payload(2048, 0), 8'h08, 1'b1);
  host_segment_submit(0, host_payload(100, 0), 8'h08, 1'b1, TX_DATA_ADDR + 64'h8008);
  host_segment_submit(64, host_payload(100, 0), 8'h08, 1'b1);
  host_segment_submit(0, host_payload(1461, 0), 8'h08, 1'b1);
  host_segment_submit(0, host_payload(1460, 0));
  wait_tx_consumed();
  drain();
  axil.read_ok(REG_DMA_STATUS, value);
  if ((value & DMA_ST_TX_ERROR) == 0) tb_error($sformatf("DMA STATUS %08h after refused descriptors", value));
  irq_cause_check(IRQ_DMA_ERROR, "DMA error");
  axil.write_ok(REG_DMA_STATUS, DMA_ST_TX_ERROR);
  axil.read_ok(REG_DMA_STATUS, value);
  if ((value & DMA_ST_TX_ERROR) != 0) tb_error($sformatf("DMA STATUS %08h after its clear", value));
  irq_clear_check(IRQ_DMA_ERROR, "DMA error");

  // receive ring cause
  peer_send(0, host_payload(300, 0));
  wait_edges(600);
  irq_cause_check(IRQ_RX_RING, "receive ring");
  rx_collect(1'b1, taken);
  irq_clear_check(IRQ_RX_RING, "receive ring");
  rx_final_check();
  for (int code = MST_ST_SENT; code <= MST_ST_SESS_RESET; code++)
    if (sb.outcome_count[code] == 0) tb_error($sformatf("no order ended with status %0d", code));
  event_check();

  // a full event ring drops and counts the records that find no room
  axil.read_ok(REG_DMA_EVENT_DROPS, drops_before);
  for (int k = 0; k < 72; k++) begin
    wait_tag_free(2'(k % 4));
    send_order(2'(k % 4), 0, TMPL_MIN, last);
  end
  drain();
  axil.read_ok(REG_DMA_EVENT_DROPS, drops_after);
  axil.read_ok(REG_DMA_STATUS, value);
  if ((value & DMA_ST_EVENT_DROP) == 0) tb_error($sformatf("DMA STATUS %08h after records were dropped", value));
  event_collect();
  foreach (sb.judged[i]) orders[sb.judged[i].order.order_id] = order_record(sb.judged[i].order, sb.judged[i].status.code, time_base);
  records = events_got.size();
  matched = 0;
  foreach (events_got[i]) begin
    string d;
    if (!orders.exists(events_got[i].index)) continue;
    d = event_record_diff(orders[events_got[i].index], events_got[i]);
    if (d != "") tb_error($sformatf("order record of order id %0d:%s", events_got[i].index, d));
    else matched++;
  end
  $display("event ring full: %0d records kept, %0d dropped, of %0d orders", records, drops_after - drops_before, sb.judged.size());
  if (records != 64) tb_error($sformatf("%0d records in a ring of 64", records));
  if (matched != records) tb_error($sformatf("%0d of %0d records match the model", matched, records));
  if (drops_after - drops_before != sb.judged.size() - records)
    tb_error($sformatf("%0d records counted as dropped, %0d expected", drops_after - drops_before, sb.judged.size() - records));
  events_got.delete();
  sb.judged.delete();
  axil.write_ok(REG_DMA_STATUS, DMA_ST_EVENT_DROP);
endtask

// HOST MEMORY ERROR RESPONSES

task automatic dma_error_check(bit [31:0] flag, string what);
  bit [31:0] value;
  axil.read_ok(REG_DMA_STATUS, value);
  if ((value & flag) == 0) tb_error($sformatf("DMA STATUS %08h after %s", value, what));
  else $display("DMA STATUS %08h after %s", value, what);
  irq_cause_check(IRQ_DMA_ERROR, what);
  axil.write_ok(REG_DMA_STATUS, value & (DMA_ST_EVENT_DROP | DMA_ST_TX_ERROR | DMA_ST_WRITE_ERROR));
  irq_clear_check(IRQ_DMA_ERROR, what);
endtask

function automatic void memory_errors_off();
  host_mem.read_error_lo = 0;
  host_mem.read_error_hi = 0;
  host_mem.write_error_lo = 0;
  host_mem.write_error_hi = 0;
endfunction

// The event and receive rings are taken up again behind a failed write, whose entry holds nothing
task automatic rings_resync();
  bit [31:0] prod;
  axil.read_ok(REG_EVENT_PROD, prod);
  event_cons = prod[15:0];
  axil.write_ok(REG_EVENT_CONS, prod);
  axil.read_ok(REG_RX_PROD, prod);
  rx_cons = prod[15:0];
  axil.write_ok(REG_RX_CONS, prod);
  foreach (rx_sent[s]) begin
    rx_sent[s] = {};
    rx_seq_base[s] = peer.conn[s].snd_nxt;
    rx_next_seq[s] = peer.conn[s].snd_nxt;
  end
endtask

// A failed read sends nothing and completes the descriptor with an error, like a refused one.
// A failed write raises the write error flag. Either raises the DMA error cause, and the DMA
// serves the next request normally.
task automatic test_host_axi_error();
  mst_strat_beat last;
  bytes_t p;
  bit [63:0] at;
  bit [31:0] seq;
  int taken;
  host_rings_setup(3, 2, 6, DMA_TX_RING | DMA_RX_RING | DMA_EVENT_RING);
  host_sessions(2, 1'b1, 32'he000_0000);
  axil.write_ok(REG_DELACK_TICKS, 32'd4);
  wait_edges(100);
  host_segment_submit(0, host_payload(300, 0));
  wait_tx_consumed();

  for (int k = 0; k < 2; k++) begin
    bit [1:0] resp;
    string name;
    resp = (k == 0) ? MST_RESP_SLVERR : MST_RESP_DECERR;
    name = (k == 0) ? "SLVERR" : "DECERR";
    host_mem.read_error_resp = resp;
    host_mem.write_error_resp = resp;

    // payload read
    p = host_payload(500, 1);
    at = tx_data_next;
    host_mem.read_error_lo = at + 64;
    host_mem.read_error_hi = at + 80;
    host_segment_submit(1, p, 8'h08, 1'b1);
    wait_tx_consumed();
    drain();
    memory_errors_off();
    dma_error_check(DMA_ST_TX_ERROR | DMA_ST_WRITE_ERROR, {name, " on a payload read"});
    host_segment_submit(1, host_payload(400, 1));
    wait_tx_consumed();

    // descriptor read, whose session the DMA cannot know
    host_mem.read_error_lo = TX_RING_ADDR + 64'(TX_DESCRIPTOR_BYTES) * (tx_prod & 7);
    host_mem.read_error_hi = host_mem.read_error_lo + 16;
    host_segment_submit(0, host_payload(200, 0), 8'h08, 1'b1);
    tx_done_expected[$].session = 64;
    wait_tx_consumed();
    drain();
    memory_errors_off();
    dma_error_check(DMA_ST_TX_ERROR | DMA_ST_WRITE_ERROR, {name, " on a descriptor read"});
    host_segment_submit(0, host_payload(250, 0));
    wait_tx_consumed();
    drain();
    event_check();

    // receive entry write
    at = rx_ring_addr + 64'(RX_ENTRY_BYTES) * (rx_cons & 3);
    host_mem.write_error_lo = at;
    host_mem.write_error_hi = at + RX_ENTRY_BYTES;
    peer_send(0, host_payload(120, 0));
    wait_edges(800);
    memory_errors_off();
    dma_error_check(DMA_ST_WRITE_ERROR, {name, " on a receive entry write"});
    $display("%s on a receive entry write: %0d write errors given", name, host_mem.write_errors_given);
    rings_resync();
    peer_send(0, host_payload(130, 0));
    wait_edges(800);
    rx_collect(1'b1, taken);
    rx_final_check();

    // payload write of a receive entry, whose header then carries the error flag
    at = rx_ring_addr + 64'(RX_ENTRY_BYTES) * (rx_cons & 3);
    host_mem.write_error_lo = at + RX_HEADER_BYTES;
    host_mem.write_error_hi = at + RX_ENTRY_BYTES;
    seq = peer.conn[0].snd_nxt;
    peer_send(0, host_payload(110, 0));
    wait_edges(800);
    memory_errors_off();
    dma_error_check(DMA_ST_WRITE_ERROR, {name, " on a receive payload write"});
    rx_flagged_entry_check(at, 0, 110, seq, {name, " on a receive payload write"});
    rings_resync();
    peer_send(0, host_payload(140, 0));
    wait_edges(800);
    rx_collect(1'b1, taken);
    rx_final_check();

    // event record write
    at = EVENT_RING_ADDR + 64'(EVENT_RECORD_BYTES) * (event_cons & 63);
    host_mem.write_error_lo = at;
    host_mem.write_error_hi = at + EVENT_RECORD_BYTES;
    wait_tag_free(2'd0);
    send_order(2'd0, 0, TMPL_MIN, last);
    drain();
    memory_errors_off();
    dma_error_check(DMA_ST_WRITE_ERROR, {name, " on an event record write"});
    rings_resync();
    sb.judged.delete();
    wait_tag_free(2'd1);
    send_order(2'd1, 1, TMPL_MIN, last);
    drain();
    event_check();
  end
  host_final_check();
  $display("host memory gave %0d read and %0d write error responses", host_mem.read_errors_given, host_mem.write_errors_given);
  if (host_mem.read_errors_given == 0 || host_mem.write_errors_given == 0) tb_error("an error response was never given");
endtask

// RESETS WITH HOST TRAFFIC

bit     reset_window;      // from the first reset edge until the rings are programmed again
int     reset_edges_seen;
int     strobed_writes_in_reset;
int     bursts_started_in_reset;
logic   awvalid_before, arvalid_before;

// After the first edge of the engine's reset, open write bursts may only finish with every strobe
// low, and no new burst may start
always @(posedge clk) begin
  if (reset_window && engine_rst === 1'b1) reset_edges_seen++;
  if (reset_window && reset_edges_seen > 0) begin
    if (axi_wvalid === 1'b1 && axi_wready === 1'b1 && axi_wstrb !== 16'h0000) strobed_writes_in_reset++;
    if ((axi_awvalid === 1'b1 && awvalid_before !== 1'b1) || (axi_arvalid === 1'b1 && arvalid_before !== 1'b1))
      bursts_started_in_reset++;
  end
  awvalid_before <= axi_awvalid;
  arvalid_before <= axi_arvalid;
end

// Ring of 16 full of large host segments and a stream of peer data, so that reads and writes
// are both open on the AXI link
task automatic host_traffic_load(int segments, int peer_segments);
  for (int k = 0; k < segments; k++) host_segment_submit(1, host_payload($urandom_range(900, 1400), 1));
  for (int k = 0; k < peer_segments; k++) peer_send(0, host_payload($urandom_range(600, 1400), 0));
endtask

task automatic rx_drain_ring(int rounds = 60);
  int taken;
  repeat (rounds) begin
    wait_edges(100);
    rx_collect(1'b1, taken);
  end
endtask

// Register read and strategy ARM offered for the first edge after the reset falls, called on the
// last edge of the engine's reset
task automatic first_edge_access(string which, bit [19:0] addr, bit [31:0] expected, bit with_arm = 1'b1);
  bit [31:0] value;
  bit [1:0] resp;
  mst_strat_beat a;
  bit taken_first;
  if (with_arm) a = arm(2'd3, 5, TMPL_MIN, edge_count + 2);
  fork
    axil.read(addr, value, resp);
    begin
      @(negedge clk);
      taken_first = axil_arvalid === 1'b1 && axil_arready === 1'b1;
    end
  join
  if (!taken_first) tb_error($sformatf("register read not taken on the first edge after %s", which));
  if (resp !== MST_RESP_OKAY || value !== expected)
    tb_error($sformatf("register %05h read %08h (%b) on the first edge after %s, %08h expected", addr, value, resp, which, expected));
  if (!with_arm) return;
  wait_beat(a);
  if (a.accepted_edge != a.at_edge) tb_error($sformatf("ARM after %s accepted on edge %0d, offered on %0d", which, a.accepted_edge, a.at_edge));
endtask

task automatic test_host_reset_core();
  bit [31:0] value;
  host_rings_setup(4, 2, 10, DMA_TX_RING | DMA_RX_RING | DMA_EVENT_RING);
  host_sessions(2, 1'b1, 32'hf000_0000);
  wait_edges(100);
  host_traffic_load(16, 12);

  // rst alone while a payload read burst is open, the engine's reset on the edge after a beat
  @(negedge clk iff (axi_rvalid === 1'b1 && axi_rready === 1'b1));
  reset_window = 1'b1;
  reset_edges_seen = 0;
  rst <= 1'b1;
  check_quiet_in_reset(8);
  @(posedge clk);
  rst <= 1'b0;
  reset_lag();
  forget_engine_state();
  foreach (sb.host_queue[s]) sb.host_queue[s].delete();
  tx_done_expected.delete();
  states_expected.delete();
  sb.judged.delete();
  first_edge_access("rst", REG_DMA_CONTROL, 32'd0);
  $display("rst high on %0d edges", reset_edges_seen);

  // the isolation stage finishes what was open, then the link stays quiet
  repeat (200) begin
    axil.read_ok(REG_DMA_STATUS, value);
    if (value & DMA_ST_QUIET) break;
  end
  if ((value & DMA_ST_QUIET) == 0) tb_error("AXI link not quiet after rst");
  wait_edges(200);
  reset_window = 1'b0;
  if (strobed_writes_in_reset != 0) tb_error($sformatf("%0d strobed write beats after rst", strobed_writes_in_reset));
  if (bursts_started_in_reset != 0) tb_error($sformatf("%0d AXI bursts started after rst", bursts_started_in_reset));
  axil.read_ok(REG_TX_CONS, value);
  if (value != 0) tb_error($sformatf("transmit consumer index %0d after rst", value));

  // full service again
  rx_ring_addr = RX_RING_ADDR + 64'h10_0000;
  host_rings_setup(4, 2, 10, DMA_TX_RING | DMA_RX_RING | DMA_EVENT_RING);
  host_sessions(2, 1'b1, 32'hf100_0000);
  wait_edges(100);
  host_traffic_load(6, 6);
  wait_tx_consumed();
  rx_drain_ring();
  drain();
  rx_final_check();
  host_final_check();
  event_check();
endtask

task automatic test_host_reset_bus();
  mst_strat_beat last;
  bit [31:0] value;
  bit [63:0] old_ring;
  int sent_before, taken;
  host_rings_setup(4, 2, 10, DMA_TX_RING | DMA_RX_RING | DMA_EVENT_RING);
  host_sessions(2, 1'b1, 32'h6000_0000);
  wait_edges(100);
  for (int s = 0; s < 64 * 1024; s += 16) host_mem.poke(RX_RING_ADDR + s, 8'h00);
  host_traffic_load(16, 12);
  sent_before = sb.order_frames;

  // rst_bus alone while a receive write burst is open and orders keep going
  fork
    for (int k = 0; k < 40; k++) begin
      wait_tag_free(2'(k % 4));
      send_order(2'(k % 4), 1, TMPL_MIN, last);
      wait_edges(30);
    end
    begin
      // the engine's reset on the edge after a write beat
      @(negedge clk iff (axi_wvalid === 1'b1 && axi_wready === 1'b1));
      rst_bus <= 1'b1;
      @(posedge clk);
      repeat (8) begin
        @(negedge clk);
        if (axi_awvalid !== 1'b0 || axi_arvalid !== 1'b0 || axi_wvalid !== 1'b0 || axi_rready !== 1'b0 || axi_bready !== 1'b0)
          tb_error("AXI link active in rst_bus");
      end
      rst_bus <= 1'b0;
      reset_lag();
      first_edge_access("rst_bus", REG_DMA_CONTROL, 32'd0, 1'b0);
    end
  join
  if (sb.order_frames - sent_before != 40) tb_error($sformatf("%0d of 40 orders sent across rst_bus", sb.order_frames - sent_before));

  // host segments the DMA never took are submitted again on the new ring
  drain();
  axil.read_ok(REG_TX_CONS, value);
  if (value != 0) tb_error($sformatf("transmit consumer index %0d after rst_bus", value));
  begin
    host_segment_t again[$];
    again = sb.host_queue[1];
    sb.host_queue[1].delete();
    tx_done_expected.delete();
    sb.judged.delete();
    events_got.delete();
    rx_overlap_ok = 1'b1;

    // entries completed in the old ring before the reset, then the rest from a new ring
    old_ring = rx_ring_addr;
    for (int k = 0; k < 4; k++) begin
      bit [63:0] entry;
      bit [31:0] seq;
      int length;
      entry = old_ring + 64'(RX_ENTRY_BYTES) * ((rx_cons + k) & 3);
      length = {host_mem.peek(entry + 1), host_mem.peek(entry)};
      for (int i = 0; i < 4; i++) seq[8*i+:8] = host_mem.peek(entry + 4 + i);
      if (length != 0 && seq_le(seq, rx_next_seq[0]) && seq_gt(seq + length, rx_next_seq[0])) rx_check_entry(entry);
    end
    rx_ring_addr = RX_RING_ADDR + 64'h20_0000;
    host_rings_setup(4, 2, 10, DMA_TX_RING | DMA_RX_RING | DMA_EVENT_RING);
    foreach (again[i]) host_segment_submit(1, again[i].payload, again[i].flags);
  end
  wait_tx_consumed();
  axil.read_ok(REG_DMA_STATUS, value);
  $display("DMA STATUS %08h, %0d host frames sent before the segments were submitted again", value, sb.host_frames);
  rx_drain_ring();
  drain();
  rx_final_check();
  host_final_check();
  $display("receive ring: %0d entries and %0d bytes checked across rst_bus", rx_entries, rx_bytes);
endtask

// DISPATCH
task automatic run_host(input string name, output bit found);
  found = 1'b1;
  case (name)
    "host_h2c":        fork test_host_h2c(); join
    "host_persist_short": fork test_host_persist_short(); join
    "host_sustained":  fork test_host_sustained(); join
    "host_c2h":        fork test_host_c2h(); join
    "host_events":     fork test_host_events(); join
    "host_axi_error":  fork test_host_axi_error(); join
    "host_reset_core": fork test_host_reset_core(); join
    "host_reset_bus":  fork test_host_reset_bus(); join
    default:           found = 1'b0;
  endcase
endtask
