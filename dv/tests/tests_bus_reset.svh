// RECEIVE ENTRIES ACROSS RST_BUS

localparam int        CUT_EARLY       = 0;   // second payload beat of an entry
localparam int        CUT_NEAR_LAST   = 1;   // payload beat before the last one
localparam int        CUT_PAYLOAD_END = 2;   // last payload beat, header not yet written
localparam int        CUT_HEADER      = 3;   // header beat taken, its response not yet given
localparam int        CUT_ANSWERED    = 4;   // edge of the header's response
localparam int        CUT_POINTS      = 5;
localparam string     CUT_NAME[CUT_POINTS] = '{"early in the payload", "one beat before the last payload beat",
                                               "between payload and header", "header unanswered",
                                               "on the header's response"};
localparam int        CUT_RING_LOG2   = 4;
localparam int        CUT_HOLD_EDGES  = 8;
localparam bit [7:0]  CUT_POISON      = 8'ha5;   // first payload beat of an entry not yet written
localparam bit [63:0] CUT_RING_A      = 64'h0000_0002_0040_0000;
localparam bit [63:0] CUT_RING_B      = 64'h0000_0002_0080_0000;

// Entry found in the old ring after a reset
typedef struct {
  bit [31:0] seq;
  int        length;
  bit        answered;   // its header write was answered before rst_bus
} cut_entry_t;

// Trigger state, shared by the write monitor and the test
int         cut_point = -1;        // armed point, -1 when idle
int         cut_length;            // payload length of every entry of the round
bit         cut_software_idle;     // no register access of the test in flight
bit         cut_fired;
bit         cut_released;
int         cut_hold;
int         cut_link_active;
bit [63:0]  cut_aw_queue[$];       // bursts whose W beats are not all taken
bit [63:0]  cut_b_queue[$];        // bursts whose response has not come
int         cut_beat;
bit         cut_answered[bit [63:0]];   // entries of the ring whose header write was answered
bit         cut_started[bit [63:0]];    // entries with payload written and header not answered
int         cut_in_flight;              // such entries on the edge of the cut
bit         cut_trace;             // +TRACE_CUT prints the end of every write burst

// Software state across one reset
bit [31:0]  cut_segment_seq[$];    // starts of the segments that the peer sent on session 0
cut_entry_t cut_scanned[$];        // entries taken from the old ring after the reset
cut_entry_t cut_repeats[$];        // of those, the ones that the new ring writes again
bit         cut_first_pending;     // the next entry is the first after a reset
int         cut_lost_total;
int         cut_repeat_total;
int         cut_repeat_unanswered;
int         cut_unanswered_found;       // unanswered headers that the old ring held
int         cut_in_flight_max;

// Offset in its entry of the first byte of the last payload beat
function automatic int cut_last_beat(int length);
  return ((RX_HEADER_BYTES + length - 1) / 16) * 16;
endfunction

function automatic bit cut_hit(int point, int offset);
  case (point)
    CUT_EARLY:       return offset == RX_HEADER_BYTES + 16;
    CUT_NEAR_LAST:   return offset == cut_last_beat(cut_length) - 16;
    CUT_PAYLOAD_END: return offset == cut_last_beat(cut_length);
    CUT_HEADER:      return offset == 0;
    default:         return 1'b0;
  endcase
endfunction

function automatic bit cut_in_ring(bit [63:0] address);
  return address >= rx_ring_addr && address < rx_ring_addr + 64'(RX_ENTRY_BYTES << CUT_RING_LOG2);
endfunction

// Called between edges. The engine's reset follows on the edge after the next one, so a header
// response taken on the next edge is not in flight at the reset.
task automatic cut_fire();
  rst_bus <= 1'b1;
  cut_fired = 1'b1;
  cut_hold = 0;
  cut_in_flight = cut_started.size();
  if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && cut_b_queue.size() > 0 && cut_started.exists(cut_b_queue[0]))
    cut_in_flight--;
endtask

// WRITE MONITOR

// A beat or a response is seen before its edge, and the port raised at once puts the engine's
// reset on the edge after it
always @(negedge clk)
  if (!engine_rst_bus && cut_point >= 0 && !cut_fired && cut_software_idle) begin
    bit [63:0] address;
    if (axi_wvalid === 1'b1 && axi_wready === 1'b1 && cut_aw_queue.size() > 0) begin
      address = cut_aw_queue[0] + 64'(16 * cut_beat);
      if (cut_in_ring(address) && cut_hit(cut_point, int'(address[10:0]))) cut_fire();
    end
    if (cut_point == CUT_ANSWERED && axi_bvalid === 1'b1 && axi_bready === 1'b1 && cut_b_queue.size() > 0 &&
        cut_in_ring(cut_b_queue[0]) && cut_b_queue[0][10:0] == 11'd0)
      cut_fire();
  end

always @(posedge clk) begin
  if (engine_rst_bus) begin
    cut_aw_queue.delete();
    cut_b_queue.delete();
    cut_started.delete();
    cut_beat = 0;
  end else begin
    if (axi_awvalid === 1'b1 && axi_awready === 1'b1) begin
      cut_aw_queue.push_back(axi_awaddr);
      cut_b_queue.push_back(axi_awaddr);
    end
    if (axi_wvalid === 1'b1 && axi_wready === 1'b1 && cut_aw_queue.size() > 0) begin
      bit [63:0] address;
      address = cut_aw_queue[0] + 64'(16 * cut_beat);
      if (cut_in_ring(address) && address[10:0] == 11'(RX_HEADER_BYTES)) cut_started[{address[63:11], 11'd0}] = 1'b1;
      if (cut_trace && axi_wlast === 1'b1)
        $display("edge %0d: write burst at %h ends at entry offset %0d", edge_count, cut_aw_queue[0], address[10:0]);
      cut_beat++;
      if (axi_wlast === 1'b1) begin
        void'(cut_aw_queue.pop_front());
        cut_beat = 0;
      end
    end
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && cut_b_queue.size() > 0) begin
      bit [63:0] address;
      address = cut_b_queue.pop_front();
      if (cut_in_ring(address) && address[10:0] == 11'd0) begin
        cut_answered[address] = 1'b1;
        if (cut_started.exists(address)) cut_started.delete(address);
      end
    end
  end

  // the port is released after it was sampled high on CUT_HOLD_EDGES edges
  if (cut_fired && !cut_released && rst_bus === 1'b1) begin
    cut_hold++;
    if (cut_hold >= CUT_HOLD_EDGES) begin
      rst_bus <= 1'b0;
      cut_released = 1'b1;
    end
  end
end

// Outputs seen between edges are sampled on the next edge, so they are judged against the
// engine's reset of that edge. At power-on they are unknown until the reset has acted once.
bit cut_reset_acted;

always @(negedge clk) begin
  if (cut_reset_acted && engine_rst_bus === 1'b1 &&
      (axi_awvalid !== 1'b0 || axi_arvalid !== 1'b0 || axi_wvalid !== 1'b0 || axi_rready !== 1'b0 ||
       axi_bready !== 1'b0))
    cut_link_active++;
  if (engine_rst_bus === 1'b1) cut_reset_acted = 1'b1;
end

// HOST SOFTWARE

function automatic void cut_poison_entry(bit [63:0] entry);
  for (int i = 0; i < RX_HEADER_BYTES; i++) host_mem.poke(entry + i, 8'h00);
  for (int i = 0; i < 16; i++) host_mem.poke(entry + RX_HEADER_BYTES + i, CUT_POISON);
  if (cut_answered.exists(entry)) cut_answered.delete(entry);
endfunction

task automatic cut_ring_poison(bit [63:0] base);
  for (int e = 0; e < (1 << CUT_RING_LOG2); e++) cut_poison_entry(base + 64'(RX_ENTRY_BYTES * e));
endtask

function automatic bit [63:0] cut_entry_address(bit [15:0] index);
  return rx_ring_addr + 64'(RX_ENTRY_BYTES) * (index & ((16'd1 << CUT_RING_LOG2) - 1));
endfunction

function automatic int cut_entry_length(bit [63:0] entry);
  return {host_mem.peek(entry + 1), host_mem.peek(entry)};
endfunction

function automatic bit [31:0] cut_entry_seq(bit [63:0] entry);
  bit [31:0] seq;
  for (int i = 0; i < 4; i++) seq[8*i+:8] = host_mem.peek(entry + 4 + i);
  return seq;
endfunction

function automatic bit cut_payload_written(bit [63:0] entry);
  for (int i = 0; i < 16; i++) if (host_mem.peek(entry + RX_HEADER_BYTES + i) != CUT_POISON) return 1'b1;
  return 1'b0;
endfunction

// Segments of the peer from SEQ 'from' up to 'to', for the count of entries missing
function automatic int cut_segments_between(bit [31:0] from, bit [31:0] to);
  int n = 0;
  foreach (cut_segment_seq[i]) if (seq_ge(cut_segment_seq[i], from) && seq_lt(cut_segment_seq[i], to)) n++;
  return n;
endfunction

// The first entry after a reset continues the stream, or repeats a tail of the entries that the old
// ring held. An entry whose header was not answered cannot have been covered by RX_PROD, so it must
// be among the repeated ones.
function automatic void cut_first_entry(bit [31:0] seq);
  int first_repeat;
  bit [31:0] expected;
  expected = rx_next_seq[0];
  first_repeat = -1;
  foreach (cut_scanned[i])
    if (first_repeat < 0 && cut_scanned[i].seq == seq) first_repeat = i;
  if (first_repeat < 0 && seq != expected) begin
    if (seq_gt(seq, expected)) begin
      int lost;
      lost = cut_segments_between(expected, seq);
      cut_lost_total += lost;
      tb_error($sformatf("first entry after rst_bus starts at SEQ %08h, %08h expected: %0d bytes in %0d entries lost",
                         seq, expected, seq - expected, lost));
    end else
      tb_error($sformatf("first entry after rst_bus starts at SEQ %08h, below %08h, so an entry that software had taken was written again",
                         seq, expected));
    rx_next_seq[0] = seq;
  end
  cut_repeats.delete();
  foreach (cut_scanned[i])
    if (first_repeat >= 0 && i >= first_repeat) cut_repeats.push_back(cut_scanned[i]);
    else if (!cut_scanned[i].answered)
      tb_error($sformatf("entry at SEQ %08h, whose header was not answered before rst_bus, was not written again",
                         cut_scanned[i].seq));
endfunction

// A repeated entry must be whole and the same as the one that the old ring held
function automatic void cut_repeat_entry(bit [63:0] entry);
  cut_entry_t r;
  int length;
  bit [31:0] seq, offset;
  r = cut_repeats.pop_front();
  length = cut_entry_length(entry);
  seq = cut_entry_seq(entry);
  cut_repeat_total++;
  if (!r.answered) cut_repeat_unanswered++;
  if (seq != r.seq || length != r.length) begin
    tb_error($sformatf("entry written again after rst_bus at SEQ %08h with %0d bytes, the old ring held SEQ %08h with %0d",
                       seq, length, r.seq, r.length));
    return;
  end
  offset = seq - rx_seq_base[0];
  for (int i = 0; i < length; i++)
    if (offset + i >= rx_sent[0].size() || host_mem.peek(entry + 16 + i) != rx_sent[0][offset+i]) begin
      tb_error($sformatf("entry written again at SEQ %08h: byte %0d differs from what the peer sent", seq, i));
      break;
    end
endfunction

function automatic void cut_take(bit [63:0] entry);
  if (cut_first_pending) begin
    cut_first_pending = 1'b0;
    cut_first_entry(cut_entry_seq(entry));
  end
  if (cut_repeats.size() > 0) cut_repeat_entry(entry);
  else rx_check_entry(entry);
endfunction

// Entries up to the producer index, checked against the peer's stream, consumed and credited
task automatic cut_collect(output int taken);
  bit [31:0] prod, seq_start;
  taken = 0;
  cut_software_idle = 1'b0;

  // a reset taken on the edge that ended the wait leaves the registers alone
  @(negedge clk);
  if (cut_fired && !cut_released) begin
    cut_software_idle = 1'b1;
    return;
  end
  axil.read_ok(REG_RX_PROD, prod);
  if (16'(prod[15:0] - rx_cons) > (16'd1 << CUT_RING_LOG2)) begin
    tb_error($sformatf("receive producer index %0d with the consumer at %0d", prod[15:0], rx_cons));
    rx_cons = prod[15:0];
  end
  seq_start = rx_next_seq[0];
  while (rx_cons != prod[15:0]) begin
    bit [63:0] entry;
    entry = cut_entry_address(rx_cons);
    cut_take(entry);
    cut_poison_entry(entry);
    rx_cons++;
    taken++;
  end
  if (taken > 0) begin
    rx_give_back();
    if (rx_next_seq[0] != seq_start) session_command(0, MST_CMD_CREDIT, rx_next_seq[0] - seq_start, 1'b0);
  end
  cut_software_idle = 1'b1;
endtask

// After a reset, software takes the entries that the old ring holds beyond its consumer, each with
// its header in place and in sequence. With host memory that stores a burst only at its response,
// these are the entries answered before the reset. Returns whether the next entry holds payload
// without its header.
task automatic cut_old_ring_scan(output int found, output bit partial);
  bit [31:0] seq_start;
  found = 0;
  partial = 1'b0;
  cut_scanned.delete();
  seq_start = rx_next_seq[0];
  repeat (1 << CUT_RING_LOG2) begin
    bit [63:0] entry;
    cut_entry_t e;
    entry = cut_entry_address(rx_cons);
    if (cut_entry_length(entry) == 0 || cut_entry_seq(entry) != rx_next_seq[0]) begin
      partial = cut_payload_written(entry);
      break;
    end
    e.seq = cut_entry_seq(entry);
    e.length = cut_entry_length(entry);
    e.answered = cut_answered.exists(entry);
    cut_scanned.push_back(e);
    rx_check_entry(entry);
    rx_cons++;
    found++;
  end
  if (rx_next_seq[0] != seq_start) session_command(0, MST_CMD_CREDIT, rx_next_seq[0] - seq_start, 1'b0);
endtask

function automatic void cut_peer_send(int length);
  bytes_t b;
  cut_segment_seq.push_back(peer.conn[0].snd_nxt);
  b = {};
  for (int i = 0; i < length; i++) b.push_back(8'($urandom_range(255)));
  peer_send(0, b);
endfunction

// Rings programmed again on the other half of host memory
task automatic cut_rings_again(bit rx_enable);
  rx_ring_addr = (rx_ring_addr == CUT_RING_A) ? CUT_RING_B : CUT_RING_A;
  cut_ring_poison(rx_ring_addr);
  cut_software_idle = 1'b0;
  host_rings_setup(4, CUT_RING_LOG2, 10, rx_enable ? (DMA_RX_RING | DMA_EVENT_RING) : DMA_EVENT_RING);
  cut_software_idle = 1'b1;
  cut_first_pending = 1'b1;
endtask

// Collects until every byte sent has reached the ring
task automatic cut_wait_delivered(string what, int timeout = 30000);
  int taken;
  longint start;
  start = edge_count;
  while ((rx_next_seq[0] != peer.conn[0].snd_nxt || cut_repeats.size() > 0) && edge_count - start < timeout) begin
    cut_collect(taken);
    wait_edges(60);
  end
  if (rx_next_seq[0] != peer.conn[0].snd_nxt)
    tb_error($sformatf("%s: receive ring stopped at SEQ %08h, the peer sent up to %08h", what, rx_next_seq[0],
                       peer.conn[0].snd_nxt));
  if (cut_repeats.size() > 0)
    tb_error($sformatf("%s: %0d entries that the new ring began to write again never came", what, cut_repeats.size()));
  cut_repeats.delete();
endtask

task automatic cut_orders(int count, string what);
  mst_strat_beat last;
  int sent_before;
  sent_before = sb.order_frames;
  for (int k = 0; k < count; k++) begin
    wait_tag_free(2'(k % 4));
    send_order(2'(k % 4), 0, TMPL_MIN, last);
  end
  for (int k = 0; k < 4; k++) wait_tag_free(2'(k));
  drain(100);
  if (sb.order_frames - sent_before != count) tb_error($sformatf("%s: %0d of %0d orders sent", what, sb.order_frames - sent_before, count));
endtask

task automatic cut_fifo_drops(output bit [31:0] value);
  axil.read_ok(REG_RX_VERDICT + 20'(4 * verdict_index("fifo_full")), value);
endtask

// Taken from the old ring after a reset, then from the new ring
task automatic cut_resume(string what, bit rx_enable, output int found, output bit partial);
  int unanswered;
  cut_old_ring_scan(found, partial);
  unanswered = 0;
  foreach (cut_scanned[i]) unanswered += !cut_scanned[i].answered;
  cut_unanswered_found += unanswered;
  $display("rst_bus %s: %0d entries without a response to their header, %0d taken from the old ring (%0d unanswered), next entry %s",
           what, cut_in_flight, found, unanswered, partial ? "cut" : "not started");
  cut_rings_again(rx_enable);
endtask

// One round: a stream of segments of one length with rst_bus asserted on the chosen write beat
task automatic cut_round(int point, int length, int segments, int spacing);
  int taken, found, repeats_before;
  bit partial, peer_done;
  longint start;
  string what;
  what = $sformatf("%s, %0d-byte segments", CUT_NAME[point], length);
  cut_length = length;
  cut_fired = 1'b0;
  cut_released = 1'b0;
  cut_point = -1;
  cut_segment_seq.delete();
  peer_done = 1'b0;
  fork
    begin
      for (int k = 0; k < segments; k++) begin
        cut_peer_send(length);
        if (k == 2) cut_point = point;
        wait_edges(spacing);
      end
      peer_done = 1'b1;
    end
  join_none

  // software takes entries until the reset comes
  start = edge_count;
  while (!cut_fired && edge_count - start < segments * spacing) begin
    cut_collect(taken);
    if (!cut_fired) wait_edges(40);
  end
  cut_point = -1;
  if (!cut_fired) begin
    wait (peer_done);
    tb_error($sformatf("rst_bus never found its edge %s", what));
    return;
  end
  wait (cut_released);
  wait_edges(2);
  if (cut_in_flight > cut_in_flight_max) cut_in_flight_max = cut_in_flight;
  repeats_before = cut_repeat_total;
  cut_resume(what, 1'b1, found, partial);
  wait (peer_done);
  cut_peer_send(length);
  cut_peer_send(length / 3 + 1);
  cut_wait_delivered($sformatf("after rst_bus %s", what));
  $display("rst_bus %s: %0d entries written again", what, cut_repeat_total - repeats_before);
  cut_orders(4, $sformatf("after rst_bus %s", what));
endtask

// Host memory that stores every write beat at once, so a header whose response never came stands in
// the old ring. Software that polls headers takes it, and the new ring must write it again with the
// same SEQ and length.
task automatic cut_round_write_through(int length, int segments, int spacing);
  int found_earlier, repeated_earlier;
  host_mem.commit_at_response = 1'b0;
  found_earlier = cut_unanswered_found;
  repeated_earlier = cut_repeat_unanswered;
  cut_round(CUT_HEADER, length, segments, spacing);
  host_mem.commit_at_response = 1'b1;
  if (cut_unanswered_found == found_earlier) tb_error("no header stood unanswered in the old ring");
  $display("write-through memory: %0d unanswered headers in the old ring, %0d of them written again with the same SEQ",
           cut_unanswered_found - found_earlier, cut_repeat_unanswered - repeated_earlier);
endtask

// The receive ring is turned off first and stays off during rst_bus and for a while after it, while
// the peer keeps sending, so the payload waits in the RX FIFO. Either every write is answered
// before the reset, or the reset comes 20 edges after the ring was turned off, with bursts open.
task automatic cut_round_ring_off(int length, int spacing, bit wait_quiet);
  int taken, found, open_bursts;
  bit partial;
  bit [31:0] prod, quiet_prod;
  int quiet;
  string what;
  what = wait_quiet ? "with the receive ring off and every write answered" :
                      "20 edges after the receive ring was turned off";
  cut_segment_seq.delete();
  for (int k = 0; k < 4; k++) begin
    cut_peer_send(length);
    wait_edges(spacing / 2);
    cut_collect(taken);
  end
  cut_software_idle = 1'b0;
  axil.write_ok(REG_DMA_CONTROL, DMA_EVENT_RING);
  cut_peer_send(length);
  if (wait_quiet) begin
    quiet = 0;
    quiet_prod = 0;
    while (quiet < 4) begin
      wait_edges(host_mem.write_latency + 50);
      axil.read_ok(REG_RX_PROD, prod);
      quiet = (host_mem.open_writes == 0 && prod == quiet_prod) ? quiet + 1 : 0;
      quiet_prod = prod;
    end
    cut_software_idle = 1'b1;
    cut_collect(taken);
    cut_peer_send(length);
    wait_edges(20);
  end else wait_edges(20);
  rst_bus <= 1'b1;
  reset_lag();
  open_bursts = host_mem.open_writes;
  cut_in_flight = cut_started.size();
  if (cut_in_flight > cut_in_flight_max) cut_in_flight_max = cut_in_flight;
  wait_edges(CUT_HOLD_EDGES - RESET_LAG);
  rst_bus <= 1'b0;
  reset_lag();
  wait_edges(2);
  $display("rst_bus %s: %0d write bursts open", what, open_bursts);
  if (!wait_quiet && open_bursts == 0) tb_error($sformatf("rst_bus %s found no write burst open", what));
  cut_peer_send(length);
  cut_resume(what, 1'b0, found, partial);
  wait_edges(spacing);
  cut_peer_send(length / 2 + 1);
  wait_edges(spacing);
  cut_software_idle = 1'b0;
  axil.write_ok(REG_DMA_CONTROL, DMA_RX_RING | DMA_EVENT_RING);
  cut_software_idle = 1'b1;
  cut_wait_delivered($sformatf("after rst_bus %s", what));
  cut_orders(4, $sformatf("after rst_bus %s", what));
endtask

// Peer segments of a few large lengths to session 0 while host write responses come late, so
// that several entries are in flight, and rst_bus asserted on chosen edges of a receive entry.
// Nothing may be lost. +RX_RING_OFF adds the rounds with the receive ring off, and +CUT_ROUNDS=0
// leaves out the others.
task automatic test_host_rx_bus_reset();
  int latency, lengths[3], spacing, cut_rounds;
  bit [31:0] drops_before, drops_after;
  if (!$value$plusargs("WRITE_LATENCY=%d", latency)) latency = 200;
  cut_trace = $test$plusargs("TRACE_CUT");
  if (!$value$plusargs("CUT_ROUNDS=%d", cut_rounds)) cut_rounds = 2 * CUT_POINTS;
  lengths = '{1460, 1201, 999};
  spacing = latency + 50;
  rx_ring_addr = CUT_RING_A;
  cut_ring_poison(rx_ring_addr);
  host_rings_setup(4, CUT_RING_LOG2, 10, DMA_RX_RING | DMA_EVENT_RING);
  host_sessions(1, 1'b0, 32'h7700_0000, 1'b0);
  host_mem.write_latency = latency;
  host_mem.commit_at_response = 1'b1;
  cut_software_idle = 1'b1;
  cut_fifo_drops(drops_before);
  wait_edges(100);

  for (int round = 0; round < cut_rounds; round++)
    cut_round(round % CUT_POINTS, lengths[round % 3], 8, spacing);
  if (cut_rounds > 0) cut_round_write_through(1201, 8, spacing);
  if ($test$plusargs("RX_RING_OFF")) begin
    cut_round_ring_off(1460, spacing, 1'b1);
    cut_round_ring_off(1100, spacing, 1'b1);
    cut_round_ring_off(1460, spacing, 1'b0);
    cut_round_ring_off(999, spacing, 1'b0);
  end

  cut_fifo_drops(drops_after);
  if (drops_after != drops_before)
    tb_error($sformatf("%0d segments dropped with the RX FIFO full, so the stream has holes that rst_bus did not make",
                       drops_after - drops_before));
  if (cut_link_active != 0) tb_error($sformatf("AXI valid or ready high on %0d edges in rst_bus", cut_link_active));
  if (cut_rounds > 0 && cut_in_flight_max < 2)
    tb_error($sformatf("at most %0d entry in flight at a reset, so no reset met several", cut_in_flight_max));
  rx_final_check();
  $display("measured: write latency %0d edges, %0d entries and %0d bytes checked, %0d entries lost, %0d written again (%0d of them unanswered), at most %0d in flight at a reset",
           latency, rx_entries, rx_bytes, cut_lost_total, cut_repeat_total, cut_repeat_unanswered, cut_in_flight_max);
endtask

task automatic run_bus_reset(input string name, output bit found);
  found = 1'b1;
  case (name)
    "host_rx_bus_reset": test_host_rx_bus_reset();
    default:             found = 1'b0;
  endcase
endtask
