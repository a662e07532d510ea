// REGISTERS OF THE RESET RULES
localparam [19:0] REG_RX_ENTRIES         = MST_REG_RX + 20'h020;
localparam [19:0] REG_S_HOST_DESCRIPTORS = 20'h70;

// RECEIVE ENTRIES ACROSS RST_BUS, TAKEN BY RX_ENTRIES

localparam int    ANSWER_OFFSETS = 5;   // edges from a header's response to the first edge of rst_bus

int        answer_offset = -1;          // armed offset, -1 when idle
int        answer_countdown;
bit        answer_due;                  // a ring header's response is taken on the coming edge
bit [15:0] entries_taken;               // entries that software has taken since rst
int        entries_from_old_ring;       // of those, taken from an old ring through RX_ENTRIES after a reset
int        entries_from_old_ring_late;  // the same in the rounds cut one to four edges after a response

// A header's response is seen before the edge that takes it, and the memory knows one edge
// earlier that it raises the response. The port raised between edges is sampled on the next one,
// and the engine's reset follows on the edge after that, so offset 0 fires when the memory is
// about to raise the response and offset k fires k-1 edges after the one seen due.
always @(negedge clk) begin
  bit rising;
  int next;
  answer_due = !engine_rst_bus && axi_bvalid === 1'b1 && axi_bready === 1'b1 && cut_b_queue.size() > 0 &&
               cut_in_ring(cut_b_queue[0]) && cut_b_queue[0][10:0] == 11'd0;
  next = (axi_bvalid === 1'b1) ? 1 : 0;
  rising = host_mem.b_rises() && cut_b_queue.size() > next && cut_in_ring(cut_b_queue[next]) &&
           cut_b_queue[next][10:0] == 11'd0;
  if (answer_countdown > 0) begin
    if (cut_fired || !cut_software_idle) answer_countdown = 0;
    else begin
      answer_countdown--;
      if (answer_countdown == 0) cut_fire();
    end
  end else if (!cut_fired && cut_software_idle) begin
    if (answer_offset == 0 && rising) cut_fire();
    else if (answer_offset == 1 && answer_due) cut_fire();
    else if (answer_offset > 1 && answer_due) answer_countdown = answer_offset - 1;
  end
end

task automatic entries_read(string when, output bit [15:0] count, output bit ok);
  bit [31:0] value;
  bit [1:0] resp;
  axil.read(REG_RX_ENTRIES, value, resp);
  ok = resp == MST_RESP_OKAY;
  count = value[15:0];
  if (!ok) tb_error($sformatf("RX_ENTRIES read %s answered %b, OKAY expected", when, resp));
  else if (value[31:16] != 16'd0) tb_error($sformatf("RX_ENTRIES %s reads %08h, bits 31:16 must be 0", when, value));
endtask

// With nothing in flight RX_ENTRIES equals the entries that software has taken
task automatic entries_count_check(string when);
  bit [15:0] count;
  bit ok;
  entries_read(when, count, ok);
  if (ok && count != entries_taken)
    tb_error($sformatf("RX_ENTRIES %0d %s, software has taken %0d entries since rst", count, when, entries_taken));
endtask

// Entries up to the producer index, checked against the peer's stream, consumed and credited
task automatic entries_collect(output int taken);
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
    rx_check_entry(entry);
    cut_poison_entry(entry);
    rx_cons++;
    entries_taken++;
    taken++;
  end
  if (taken > 0) begin
    rx_give_back();
    if (rx_next_seq[0] != seq_start) session_command(0, MST_CMD_CREDIT, rx_next_seq[0] - seq_start, 1'b0);
  end
  cut_software_idle = 1'b1;
endtask

// After rst_bus and before the ring is programmed again, software takes the old ring's entries
// from its own count up to RX_ENTRIES. Every later entry must come first in the new ring.
task automatic entries_recover(string what, output int from_old);
  bit [31:0] seq_start;
  bit [15:0] count, pending;
  bit ok;
  from_old = 0;
  entries_read({"after rst_bus ", what}, count, ok);
  if (!ok) count = entries_taken;
  pending = count - entries_taken;
  if (pending > (16'd1 << CUT_RING_LOG2)) begin
    tb_error($sformatf("rst_bus %s: RX_ENTRIES %0d with %0d entries taken, more than the ring holds", what, count,
                       entries_taken));
    pending = 0;
  end
  seq_start = rx_next_seq[0];
  repeat (pending) begin
    bit [63:0] entry;
    entry = cut_entry_address(rx_cons);
    rx_check_entry(entry);
    cut_poison_entry(entry);
    rx_cons++;
    entries_taken++;
    from_old++;
  end
  if (rx_next_seq[0] != seq_start) session_command(0, MST_CMD_CREDIT, rx_next_seq[0] - seq_start, 1'b0);
  entries_from_old_ring += from_old;

  // ring programmed again on the other half of host memory
  rx_ring_addr = (rx_ring_addr == CUT_RING_A) ? CUT_RING_B : CUT_RING_A;
  cut_ring_poison(rx_ring_addr);
  host_rings_setup(4, CUT_RING_LOG2, 10, DMA_RX_RING | DMA_EVENT_RING);
endtask

task automatic entries_wait_delivered(string what, int timeout = 30000);
  int taken;
  longint start;
  start = edge_count;
  while (rx_next_seq[0] != peer.conn[0].snd_nxt && edge_count - start < timeout) begin
    entries_collect(taken);
    wait_edges(60);
  end
  if (rx_next_seq[0] != peer.conn[0].snd_nxt)
    tb_error($sformatf("%s: receive ring stopped at SEQ %08h, the peer sent up to %08h", what, rx_next_seq[0],
                       peer.conn[0].snd_nxt));
endtask

// One round of eight segments with rst_bus on the chosen edge. An offset of 0 or more counts
// edges from a header's response, otherwise 'point' is a cut of the write monitor.
task automatic entries_round(int offset, int point, int length, int spacing);
  int taken, from_old;
  bit peer_done;
  longint start;
  string what;
  if (offset >= 0) what = $sformatf("%0d edges after a header's response, %0d-byte segments", offset, length);
  else what = $sformatf("%s, %0d-byte segments", CUT_NAME[point], length);
  cut_length = length;
  cut_fired = 1'b0;
  cut_released = 1'b0;
  cut_point = -1;
  answer_offset = -1;
  answer_countdown = 0;
  peer_done = 1'b0;
  fork
    begin
      for (int k = 0; k < 8; k++) begin
        cut_peer_send(length);
        if (k == 2) begin
          if (offset >= 0) answer_offset = offset;
          else cut_point = point;
        end
        wait_edges(spacing);
      end
      peer_done = 1'b1;
    end
  join_none

  // software takes entries until the reset comes
  start = edge_count;
  while (!cut_fired && edge_count - start < 8 * spacing) begin
    entries_collect(taken);
    if (!cut_fired) wait_edges(40);
  end
  cut_point = -1;
  answer_offset = -1;
  if (!cut_fired) begin
    wait (peer_done);
    tb_error($sformatf("rst_bus never found its edge %s", what));
    return;
  end
  wait (cut_released);
  wait_edges(2);
  if (cut_in_flight > cut_in_flight_max) cut_in_flight_max = cut_in_flight;
  entries_recover(what, from_old);
  if (offset > 0) entries_from_old_ring_late += from_old;
  $display("rst_bus %s: %0d entries without a response to their header, %0d taken from the old ring by RX_ENTRIES",
           what, cut_in_flight, from_old);

  wait (peer_done);
  cut_peer_send(length);
  cut_peer_send(length / 3 + 1);
  entries_wait_delivered($sformatf("after rst_bus %s", what));
  cut_orders(4, $sformatf("after rst_bus %s", what));
  entries_count_check($sformatf("after rst_bus %s and the stream delivered", what));
endtask

// Peer segments to session 0 with host write responses 200 edges late, rst_bus raised 0 to 4
// edges after a header's response and at the cuts inside an entry, and software that follows
// RX_ENTRIES. Every byte must reach software exactly once and in order.
task automatic test_rx_entries_bus_reset();
  int latency, spacing, lengths[3], from_old;
  bit [31:0] drops_before, drops_after;
  bit [15:0] count;
  bit ok;
  if (!$value$plusargs("WRITE_LATENCY=%d", latency)) latency = 200;
  cut_trace = $test$plusargs("TRACE_CUT");
  lengths = '{1460, 1201, 999};
  spacing = latency + 50;
  entries_read("after rst", count, ok);
  if (ok && count != 16'd0) tb_error($sformatf("RX_ENTRIES %0d after rst", count));

  rx_ring_addr = CUT_RING_A;
  cut_ring_poison(rx_ring_addr);
  host_rings_setup(4, CUT_RING_LOG2, 10, DMA_RX_RING | DMA_EVENT_RING);
  host_sessions(1, 1'b0, 32'h7900_0000, 1'b0);
  host_mem.write_latency = latency;
  host_mem.commit_at_response = 1'b1;
  cut_software_idle = 1'b1;
  entries_taken = 0;
  cut_fifo_drops(drops_before);
  wait_edges(100);

  // a quiet rst_bus keeps the count
  for (int k = 0; k < 3; k++) begin
    cut_peer_send(700 + 100 * k);
    wait_edges(spacing);
  end
  entries_wait_delivered("before any reset");
  entries_count_check("before any reset");
  if (entries_taken != 16'd3) tb_error($sformatf("%0d entries taken for 3 segments", entries_taken));
  reset_bus_alone();
  wait_edges(4);
  entries_count_check("after a quiet rst_bus");
  entries_recover("with nothing in flight", from_old);
  if (from_old != 0) tb_error($sformatf("%0d entries taken from the old ring after a quiet rst_bus", from_old));

  for (int offset = 0; offset < ANSWER_OFFSETS; offset++) entries_round(offset, -1, lengths[offset % 3], spacing);
  for (int point = CUT_EARLY; point <= CUT_HEADER; point++) entries_round(-1, point, lengths[point % 3], spacing);

  // host memory that stores a beat at once, so the cut header stands unanswered in the old ring
  host_mem.commit_at_response = 1'b0;
  entries_round(-1, CUT_HEADER, 1201, spacing);
  host_mem.commit_at_response = 1'b1;

  cut_fifo_drops(drops_after);
  if (drops_after != drops_before)
    tb_error($sformatf("%0d segments dropped with the RX FIFO full, so the stream has holes that rst_bus did not make",
                       drops_after - drops_before));
  if (cut_link_active != 0) tb_error($sformatf("AXI valid or ready high on %0d edges in rst_bus", cut_link_active));
  if (entries_from_old_ring_late == 0)
    tb_error("no reset one to four edges after a header's response left an entry for software to take by RX_ENTRIES");
  if (cut_in_flight_max < 2) tb_error($sformatf("at most %0d entry in flight at a reset", cut_in_flight_max));
  rx_final_check();
  $display("measured: %0d entries and %0d bytes checked, %0d taken from an old ring by RX_ENTRIES (%0d after a response), at most %0d in flight at a reset",
           rx_entries, rx_bytes, entries_from_old_ring, entries_from_old_ring_late, cut_in_flight_max);

  // rst clears the count
  drain();
  reset_core_alone();
  wait_edges(4);
  entries_read("after rst at the end", count, ok);
  if (ok && count != 16'd0) tb_error($sformatf("RX_ENTRIES %0d after rst, 0 expected", count));
  foreach (sb.host_queue[s]) sb.host_queue[s].delete();
  tx_done_expected.delete();
  states_expected.delete();
endtask

// HOST DESCRIPTORS ACROSS RST_BUS

localparam bit [7:0] DESC_OK        = 8'd0;
localparam bit [7:0] DESC_TOO_LONG  = 8'd1;
localparam bit [7:0] DESC_BAD       = 8'd2;
localparam bit [7:0] DESC_BUS_ERROR = 8'd3;
localparam bit [7:0] DESC_DROPPED   = 8'hff;   // session reset while read, any status
localparam int       DESC_SESSIONS  = 2;

typedef struct {
  bytes_t   payload;
  bit [7:0] status;   // what the DMA must finish it with
  bit       known;    // software has its outcome from a record or from the counts
  bit       failed;   // software's view of it
} desc_t;

typedef struct {
  int        session;
  int        position;
  bit [15:0] index;
} desc_pending_t;

desc_t         desc_list[DESC_SESSIONS][$];   // descriptors of each session since its open
desc_pending_t desc_pending[$];               // descriptors of the current ring whose record is awaited
bit [63:0]     desc_buffer_next;
int            desc_records_seen;

// Read beat watch for a session reset in mid-segment
bit [63:0] watch_first, watch_last;
bit        watch_first_seen, watch_last_seen;
bit [63:0] watch_ar_queue[$];
int        watch_beat;

always @(posedge clk) begin
  if (engine_rst_bus) begin
    watch_ar_queue.delete();
    watch_beat = 0;
  end else begin
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) watch_ar_queue.push_back(axi_araddr);
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && watch_ar_queue.size() > 0) begin
      bit [63:0] address;
      address = watch_ar_queue[0] + 64'(16 * watch_beat);
      if (address == watch_first) watch_first_seen = 1'b1;
      if (address == watch_last) watch_last_seen = 1'b1;
      watch_beat++;
      if (axi_rlast === 1'b1) begin
        void'(watch_ar_queue.pop_front());
        watch_beat = 0;
      end
    end
  end
end

function automatic string desc_name(bit [7:0] status);
  case (status)
    DESC_OK:        return "OK";
    DESC_TOO_LONG:  return "TOO_LONG";
    DESC_BAD:       return "BAD_DESC";
    DESC_BUS_ERROR: return "BUS_ERROR";
    default:        return "reset while read";
  endcase
endfunction

// Descriptor with its payload in a buffer of its own, an offset of 8 making it misaligned. A
// BUS_ERROR descriptor gets an error response on its middle payload beat. Returns the address of
// that beat.
task automatic desc_submit(int s, bit [7:0] status, bytes_t payload, bit doorbell, output bit [63:0] middle,
                           input bit misaligned = 1'b0);
  desc_t d;
  desc_pending_t p;
  bit [63:0] address;
  address = desc_buffer_next;
  desc_buffer_next += 64'((payload.size() + 15) / 16 * 16 + 16);
  if (misaligned) address += 64'd8;
  middle = address + 64'((payload.size() / 2) / 16 * 16);
  if (status == DESC_BUS_ERROR) begin
    host_mem.read_error_resp = MST_RESP_SLVERR;
    host_mem.read_error_lo = middle;
    host_mem.read_error_hi = middle + 16;
  end
  p.session = s;
  p.position = desc_list[s].size();
  p.index = tx_prod;
  desc_pending.push_back(p);
  host_segment_submit(s, payload, 8'h08, status != DESC_OK, address, doorbell);
  d.payload = payload;
  d.status = status;
  d.known = 1'b0;
  d.failed = 1'b0;
  desc_list[s].push_back(d);
endtask

// Completion records of the current ring, matched to the descriptors by ring index
task automatic desc_records(string when);
  event_collect();
  foreach (events_got[i])
    if (events_got[i].kind == EVENT_TX_DONE) begin
      int k;
      k = -1;
      foreach (desc_pending[j]) if (k < 0 && desc_pending[j].index == events_got[i].index) k = j;
      if (k < 0) begin
        tb_error($sformatf("completion record for ring index %0d %s, which no descriptor awaits", events_got[i].index, when));
        continue;
      end
      begin
        desc_pending_t p;
        p = desc_pending[k];
        desc_pending.delete(k);
        desc_records_seen++;
        if (p.position >= desc_list[p.session].size()) continue;
        if (desc_list[p.session][p.position].status != DESC_DROPPED &&
            events_got[i].status != desc_list[p.session][p.position].status)
          tb_error($sformatf("session %0d descriptor %0d %s: completion status %0d, %s expected", p.session, p.position,
                             when, events_got[i].status, desc_name(desc_list[p.session][p.position].status)));
        if (events_got[i].session != 8'(p.session))
          tb_error($sformatf("completion record of ring index %0d names session %0d, %0d expected", p.index,
                             events_got[i].session, p.session));
        desc_list[p.session][p.position].known = 1'b1;
        desc_list[p.session][p.position].failed = events_got[i].status != DESC_OK;
      end
    end
  events_got.delete();
endtask

task automatic desc_read(int s, string when, output bit [31:0] descriptors, output bit [31:0] segments,
                         output bit [31:0] bytes, output bit ok);
  bit [1:0] resp[3];
  axil.read(session_reg(s, REG_S_HOST_DESCRIPTORS), descriptors, resp[0]);
  axil.read(session_reg(s, REG_S_HOST_SEGMENTS), segments, resp[1]);
  axil.read(session_reg(s, REG_S_HOST_BYTES), bytes, resp[2]);
  ok = resp[0] == MST_RESP_OKAY && resp[1] == MST_RESP_OKAY && resp[2] == MST_RESP_OKAY;
  if (!ok)
    tb_error($sformatf("session %0d %s: HOST_DESCRIPTORS read answered %b, HOST_SEGMENTS %b and HOST_BYTES %b, OKAY expected",
                       s, when, resp[0], resp[1], resp[2]));
endtask

// Descriptors, kept segments and their bytes among the first 'count' of session s
function automatic void desc_model(int s, int count, output int descriptors, output int segments, output int bytes);
  descriptors = count;
  segments = 0;
  bytes = 0;
  for (int i = 0; i < count && i < desc_list[s].size(); i++)
    if (desc_list[s][i].status == DESC_OK) begin
      segments++;
      bytes += desc_list[s][i].payload.size();
    end
endfunction

task automatic desc_expect(int s, string when);
  bit [31:0] descriptors, segments, bytes;
  int want_descriptors, want_segments, want_bytes;
  bit ok;
  desc_read(s, when, descriptors, segments, bytes, ok);
  desc_model(s, desc_list[s].size(), want_descriptors, want_segments, want_bytes);
  if (descriptors != 32'(want_descriptors) || segments != 32'(want_segments) || bytes != 32'(want_bytes))
    tb_error($sformatf("session %0d %s: HOST_DESCRIPTORS %0d, HOST_SEGMENTS %0d, HOST_BYTES %0d, model %0d, %0d and %0d", s,
                       when, descriptors, segments, bytes, want_descriptors, want_segments, want_bytes));
endtask

// The peer holds every kept byte of session s once, in ring order, and nothing of a failed one
function automatic void desc_stream_check(int s, string when);
  bytes_t want, got;
  foreach (desc_list[s][i])
    if (desc_list[s][i].status == DESC_OK)
      for (int k = 0; k < desc_list[s][i].payload.size(); k++) want.push_back(desc_list[s][i].payload[k]);
  got = peer.received_stream(s);
  if (got.size() != want.size()) begin
    tb_error($sformatf("session %0d %s: the peer holds %0d host bytes, the kept descriptors carry %0d", s, when,
                       got.size(), want.size()));
    return;
  end
  foreach (got[i])
    if (got[i] != want[i]) begin
      tb_error($sformatf("session %0d %s: peer stream differs from the kept descriptors at byte %0d", s, when, i));
      return;
    end
endfunction

// Software after rst_bus: the first HOST_DESCRIPTORS descriptors are finished, HOST_SEGMENTS of
// them kept. Failures whose record was lost are found from HOST_BYTES, and every descriptor after
// the finished ones is submitted again on the new ring.
task automatic desc_after_reset(int s, int finished, string what);
  bit [31:0] descriptors, segments, bytes;
  int want_descriptors, want_segments, want_bytes;
  int unknown[$], failures_seen, missing, fits, kept_known;
  bit [31:0] choice;
  bit ok;
  desc_t again[$];
  bit [63:0] middle;
  desc_read(s, what, descriptors, segments, bytes, ok);
  desc_model(s, finished, want_descriptors, want_segments, want_bytes);
  $display("session %0d %s: HOST_DESCRIPTORS %0d, HOST_SEGMENTS %0d, HOST_BYTES %0d, model %0d, %0d and %0d", s, what,
           descriptors, segments, bytes, want_descriptors, want_segments, want_bytes);
  if (descriptors != 32'(want_descriptors) || segments != 32'(want_segments) || bytes != 32'(want_bytes)) begin
    tb_error($sformatf("session %0d %s: HOST_DESCRIPTORS %0d, HOST_SEGMENTS %0d, HOST_BYTES %0d, model %0d, %0d and %0d",
                       s, what, descriptors, segments, bytes, want_descriptors, want_segments, want_bytes));
    descriptors = want_descriptors;
    segments = want_segments;
    bytes = want_bytes;
  end

  // failures that no record told
  failures_seen = 0;
  kept_known = 0;
  for (int i = 0; i < descriptors; i++)
    if (!desc_list[s][i].known) unknown.push_back(i);
    else if (desc_list[s][i].failed) failures_seen++;
    else kept_known += desc_list[s][i].payload.size();
  missing = int'(descriptors - segments) - failures_seen;
  fits = 0;
  choice = 0;
  if (missing < 0 || missing > unknown.size() || unknown.size() > 16)
    tb_error($sformatf("session %0d %s: %0d failures in records, %0d descriptors with none, and HOST_DESCRIPTORS less HOST_SEGMENTS is %0d",
                       s, what, failures_seen, unknown.size(), descriptors - segments));
  else
    for (int mask = 0; mask < (1 << unknown.size()); mask++)
      if ($countones(mask) == missing) begin
        int sum;
        sum = kept_known;
        foreach (unknown[u]) if (!mask[u]) sum += desc_list[s][unknown[u]].payload.size();
        if (32'(sum) == bytes) begin
          fits++;
          choice = mask;
        end
      end
  if (fits != 1) tb_error($sformatf("session %0d %s: %0d ways to choose the %0d failed descriptors give HOST_BYTES %0d",
                                       s, what, fits, missing, bytes));
  foreach (unknown[u]) begin
    desc_list[s][unknown[u]].known = 1'b1;
    desc_list[s][unknown[u]].failed = (fits == 1) ? choice[u] : desc_list[s][unknown[u]].status != DESC_OK;
  end
  for (int i = 0; i < descriptors; i++)
    if (desc_list[s][i].failed != (desc_list[s][i].status != DESC_OK))
      tb_error($sformatf("session %0d %s: software takes descriptor %0d (%s) as %s", s, what, i,
                         desc_name(desc_list[s][i].status), desc_list[s][i].failed ? "failed" : "kept"));

  // the rest again on a new ring
  for (int i = descriptors; i < desc_list[s].size(); i++) again.push_back(desc_list[s][i]);
  while (desc_list[s].size() > descriptors) void'(desc_list[s].pop_back());
  desc_pending.delete();
  host_rings_setup(4, 4, 10, DMA_TX_RING | DMA_EVENT_RING);
  sb.host_queue[s].delete();
  foreach (again[i]) desc_submit(s, again[i].status, again[i].payload, 1'b0, middle);
  keep_doorbell();
  $display("session %0d %s: %0d descriptors finished, %0d failed without a record, %0d submitted again", s, what,
           descriptors, missing, again.size());
endtask

// Five descriptors on session 0: a kept one, one that fails with 'status', a kept one, one whose
// middle payload beat raises rst_bus, and one more. Host writes answer 3,000 edges late, so no
// completion record of the round reaches software.
task automatic desc_cut_round(bit [7:0] status);
  bit [63:0] middle, cut_address;
  int lengths[5], cut_position;
  longint start;
  string what;
  what = $sformatf("after rst_bus behind a %s descriptor", desc_name(status));
  lengths[0] = $urandom_range(200, 400);
  lengths[1] = (status == DESC_TOO_LONG) ? 2000 : $urandom_range(500, 700);
  lengths[2] = $urandom_range(800, 1000);
  lengths[3] = 1300;
  lengths[4] = $urandom_range(100, 180);
  host_mem.write_latency = 3000;
  keep_fired = 1'b0;
  keep_released = 1'b0;
  keep_software_idle = 1'b0;
  cut_position = -1;
  for (int k = 0; k < 5; k++) begin
    bit [7:0] st;
    st = (k == 1) ? status : DESC_OK;
    desc_submit(0, st, host_payload(lengths[k], 0), 1'b0, middle, k == 1 && status == DESC_BAD);
    if (k == 3) begin
      cut_address = middle;
      cut_position = desc_list[0].size() - 1;
    end
  end
  keep_cut_address = cut_address;
  keep_armed = 1'b1;
  keep_doorbell();
  keep_software_idle = 1'b1;
  start = edge_count;
  while (!keep_fired && edge_count - start < 40000) @(negedge clk);
  keep_armed = 1'b0;
  if (!keep_fired) begin
    tb_error($sformatf("rst_bus never found the read beat at %h %s", cut_address, what));
    return;
  end
  wait (keep_released);
  wait_edges(2);
  memory_errors_off();
  host_mem.write_latency = 2;
  keep_wire_quiet();
  desc_after_reset(0, cut_position, what);
  wait_tx_consumed();
  keep_wire_quiet();
  desc_records(what);
  desc_expect(0, {what, " and the rest submitted again"});
  desc_stream_check(0, what);
endtask

// One descriptor of every status on session s, then their records and the counts
task automatic desc_all_statuses(int s);
  bit [63:0] middle;
  desc_submit(s, DESC_OK, host_payload(400, s), 1'b1, middle);
  desc_submit(s, DESC_TOO_LONG, host_payload(2000, s), 1'b1, middle);
  desc_submit(s, DESC_BAD, host_payload(333, s), 1'b1, middle, 1'b1);
  desc_submit(s, DESC_BAD, host_payload(0, s), 1'b1, middle);
  desc_submit(s, DESC_BAD, host_payload(2100, s), 1'b1, middle);
  desc_submit(s, DESC_BUS_ERROR, host_payload(600, s), 1'b1, middle);
  desc_submit(s, DESC_OK, host_payload(500, s), 1'b1, middle);
  wait_tx_consumed();
  keep_wire_quiet();
  memory_errors_off();
  desc_records("with one descriptor of every status");
  desc_expect(s, "after one descriptor of every status");
  desc_stream_check(s, "after one descriptor of every status");
endtask

// Session 1 is aborted and opened again while the payload of its segment is read slowly. The
// segment must not be sent nor counted in either connection's counts, although its descriptor
// finishes after the open.
task automatic desc_reset_while_read();
  bytes_t payload;
  bit [63:0] middle, address;
  longint start;
  payload = host_payload(1400, 1);
  address = desc_buffer_next;
  watch_first = address;
  watch_last = address + 64'((payload.size() - 1) / 16 * 16);
  watch_first_seen = 1'b0;
  watch_last_seen = 1'b0;
  desc_submit(1, DESC_DROPPED, payload, 1'b1, middle);
  start = edge_count;
  while (!watch_first_seen && edge_count - start < 20000) @(negedge clk);
  if (!watch_first_seen) begin
    tb_error("the payload read of the segment of session 1 never began");
    return;
  end
  host_mem.rvalid_percent = 1;
  session_command(1, MST_CMD_ABORT, 32'd0, 1'b0);
  sb.session_reset(1, edge_count);
  wait_edges(200);
  peer.conn[1].state = PEER_LISTEN;
  session_open(1, 32'h6a00_0000);
  if (watch_last_seen) tb_error("the last payload beat came before the session was open again, so the case was not reached");

  // the descriptor belongs to the connection before the open, so the new counts leave it out
  desc_list[1].delete();
  foreach (desc_pending[j]) if (desc_pending[j].session == 1) desc_pending[j].position = 1 << 20;
  host_mem.rvalid_percent = 100;
  wait_tx_consumed();
  keep_wire_quiet();
  if (!watch_last_seen) tb_error("the last payload beat of the segment of session 1 never came");
  desc_records("after an abort and open while its segment was read");
  desc_expect(1, "after an abort and open while its segment was read");
  desc_submit(1, DESC_OK, host_payload(700, 1), 1'b1, middle);
  wait_tx_consumed();
  keep_wire_quiet();
  desc_records("after a segment on the reopened session");
  desc_expect(1, "after a segment on the reopened session");
  desc_stream_check(1, "after a segment on the reopened session");
endtask

// HOST_DESCRIPTORS counts every status, keeps its value across rst_bus and clears at an open.
// After rst_bus with a failed descriptor's record lost, software must find the failure from the
// counts, submit exactly the unfinished descriptors again, and the peer must hold each kept byte
// once. A segment read while its session is aborted and opened again is never counted.
task automatic test_host_descriptors_bus_reset();
  bit [3:0] state;
  host_init();
  host_timers(391, 1000, 100, 50, 60000);
  for (int s = 0; s < DESC_SESSIONS; s++) desc_expect(s, "after reset");
  host_rings_setup(4, 4, 10, DMA_TX_RING | DMA_EVENT_RING);
  host_mem.read_latency = 40;
  desc_buffer_next = TX_DATA_ADDR;
  for (int s = 0; s < DESC_SESSIONS; s++) begin
    session_setup(s, 1'b0, 1'b0, 1'b0);
    session_open(s, 32'h6600_0000 + 32'(s) * 32'h0100_0000);
    desc_expect(s, "after the open");
  end

  desc_all_statuses(0);

  // rst_bus with nothing in flight leaves the counts alone
  reset_bus_alone();
  wait_edges(4);
  desc_expect(0, "after a quiet rst_bus");
  desc_pending.delete();
  host_rings_setup(4, 4, 10, DMA_TX_RING | DMA_EVENT_RING);

  desc_reset_while_read();
  desc_cut_round(DESC_BUS_ERROR);
  desc_cut_round(DESC_TOO_LONG);
  desc_cut_round(DESC_BAD);

  // an abort keeps the counts, a passive and an active open clear them
  session_command(0, MST_CMD_ABORT, 32'd0, 1'b0);
  sb.session_reset(0, edge_count);
  wait_edges(400);
  desc_expect(0, "after its abort");
  session_command(0, MST_CMD_LISTEN, 32'd0, 1'b0);
  session_state(0, state);
  if (state != MST_STATE_LISTEN) tb_error($sformatf("session 0 in state %0d after the passive open", state));
  desc_list[0].delete();
  desc_expect(0, "after the passive open");
  session_command(0, MST_CMD_ABORT, 32'd0, 1'b0);
  peer.conn[0].state = PEER_LISTEN;
  session_open(0, 32'h6b00_0000);
  desc_expect(0, "after the second active open");
  host_final_check();
  tx_done_expected.delete();
  $display("measured: %0d completion records matched, %0d descriptors on session 0 and %0d on session 1 before the last open",
           desc_records_seen, desc_list[0].size(), desc_list[1].size());
endtask

// REGISTER ACCESSES DURING RST_BUS

localparam int PORT_HOLD = 8;   // edges on which rst_bus is high

longint port_ar_edge, port_r_edge, port_aw_edge, port_w_edge, port_b_edge;
longint port_reset_first, port_reset_last;
bit     port_reset_before;
int     port_read_delay, port_write_delay;   // edges from offer to acceptance on an idle port
int     port_dma_latency[2];                 // edges from acceptance to the response of a DMA read, write

always @(posedge clk) begin
  if (axil_arvalid === 1'b1 && axil_arready === 1'b1) port_ar_edge = edge_count;
  if (axil_rvalid === 1'b1 && axil_rready === 1'b1) port_r_edge = edge_count;
  if (axil_awvalid === 1'b1 && axil_awready === 1'b1) port_aw_edge = edge_count;
  if (axil_wvalid === 1'b1 && axil_wready === 1'b1) port_w_edge = edge_count;
  if (axil_bvalid === 1'b1 && axil_bready === 1'b1) port_b_edge = edge_count;
  if (engine_rst_bus === 1'b1) begin
    if (!port_reset_before) port_reset_first = edge_count;
    port_reset_last = edge_count;
  end
  port_reset_before = engine_rst_bus === 1'b1;
end

task automatic wait_until_edge(longint e);
  while (edge_count < e) @(posedge clk);
endtask

// One access; returns the edge of its acceptance and of its response handshake
task automatic port_access(bit write, bit [19:0] addr, bit [31:0] data, output bit [1:0] resp, output bit [31:0] value,
                           output longint accepted, output longint answered);
  value = 0;
  if (write) axil.write(addr, data, resp);
  else axil.read(addr, value, resp);

  // the monitor records the handshake of the edge on which the access returned
  @(negedge clk);
  if (write) begin
    accepted = (port_aw_edge > port_w_edge) ? port_aw_edge : port_w_edge;
    answered = port_b_edge;
  end else begin
    accepted = port_ar_edge;
    answered = port_r_edge;
  end
endtask

// Offer and acceptance edges of an idle port, and the latency of a DMA read
task automatic port_calibrate();
  bit [1:0] resp;
  bit [31:0] value;
  longint offered, accepted, answered;
  wait_edges(4);
  @(posedge clk);
  offered = edge_count + 1;
  port_access(1'b0, REG_ID, 32'd0, resp, value, accepted, answered);
  port_read_delay = int'(accepted - offered);
  @(posedge clk);
  offered = edge_count + 1;
  port_access(1'b1, REG_TX_BASE_LO, 32'h0005_6780, resp, value, accepted, answered);
  port_write_delay = int'(accepted - offered);
  port_dma_latency[1] = int'(answered - accepted);
  @(posedge clk);
  port_access(1'b0, REG_TX_BASE_LO, 32'd0, resp, value, accepted, answered);
  port_dma_latency[0] = int'(answered - accepted);
  if (resp != MST_RESP_OKAY || value != 32'h0005_6780)
    tb_error($sformatf("transmit ring base reads %08h (%b) before any reset, 00056780 written", value, resp));
  $display("register port: read accepted %0d and write %0d edges after the offer, DMA read answered %0d and write %0d edges after acceptance",
           port_read_delay, port_write_delay, port_dma_latency[0], port_dma_latency[1]);
  if (port_read_delay < 0 || port_write_delay < 0 || port_read_delay > 3 || port_write_delay > 3)
    tb_error("the idle register port does not take an access within 3 edges of its offer");
endtask

// rst_bus high for PORT_HOLD edges and one access aimed to be accepted 'at' edges after its
// first edge. The host's master is reset with the engine, so an access offered in rst_bus is not
// taken and is dropped, and the master offers it again after the reset. An access taken before
// rst_bus and not answered is ended on both sides. The register port model gives every response,
// whether an ended access was carried out, and the value read back.
task automatic port_case(string what, bit write, int at, bit [19:0] addr, bit [31:0] data, bit dma_region);
  bit [1:0] resp;
  bit [31:0] value;
  longint start, target, accepted, answered;
  bit in_reset, ended;
  int delay, timeouts_before, first_new;
  mst_reg_access seen;
  if (dma_region) axil.write_ok(REG_TX_BASE_LO, 32'h0005_6780);
  wait_edges(10);
  @(posedge clk);
  start = edge_count;
  delay = write ? port_write_delay : port_read_delay;
  target = start + 5 + RESET_LAG + at;
  first_new = port_model.finished.size();
  fork
    begin
      wait_until_edge(start + 4);
      rst_bus <= 1'b1;
      wait_until_edge(start + 4 + PORT_HOLD);
      rst_bus <= 1'b0;
    end
    begin
      wait_until_edge(target - 1 - delay);
      timeouts_before = axil.timeouts;
      port_access(write, addr, data, resp, value, accepted, answered);
      ended = axil.ended_by_reset;
    end
  join
  wait_edges(2);
  if (axil.timeouts != timeouts_before) begin
    tb_error($sformatf("%s: %s of %05h never answered", what, write ? "write" : "read", addr));
    return;
  end
  in_reset = target >= port_reset_first && target <= port_reset_last;
  seen = (port_model.finished.size() > first_new) ? port_model.finished[first_new] : null;
  if (seen != null)
    $display("%s: %s of %05h taken on edge %0d, %s, rst_bus high on edges %0d to %0d", what, write ? "write" : "read",
             addr, seen.taken_edge(), seen.ended_edge >= 0 ?
             $sformatf("ended, %s", seen.carried_out ? "carried out" : "not carried out") :
             $sformatf("answered %b with %08h on edge %0d", seen.seen_resp, seen.seen_rdata, seen.answer_edge),
             port_reset_first, port_reset_last);
  else $display("%s: %s of %05h not taken, rst_bus high on edges %0d to %0d", what, write ? "write" : "read", addr,
                port_reset_first, port_reset_last);

  if (in_reset) begin
    if (seen != null) tb_error($sformatf("%s: the port took a part of the access while rst_bus was high", what));
    if (!ended) tb_error($sformatf("%s: the master's access offered in rst_bus was not dropped", what));
    if (write) axil.write(addr, data, resp);
    else axil.read(addr, value, resp);
    if (axil.ended_by_reset || resp !== MST_RESP_OKAY)
      tb_error($sformatf("%s: the access offered again after rst_bus answered %b", what, resp));
  end else if (at < 0) begin
    if (seen == null || seen.ended_edge != port_reset_first)
      tb_error($sformatf("%s: the access taken before rst_bus was not ended on its first edge", what));
    else if (!ended) tb_error($sformatf("%s: the master got a response to an access that rst_bus ended", what));
  end else begin
    if (accepted != target)
      tb_error($sformatf("%s: accepted on edge %0d, aimed at edge %0d (rst_bus high from edge %0d)", what, accepted,
                         target, port_reset_first));
    if (ended || seen == null || seen.answer_edge < 0) tb_error($sformatf("%s: not answered", what));
  end

  // the write's register afterwards, as the model has it
  if (write) axil.read(addr, value, resp);
  wait_edges(2);
  port_model_report(what);
endtask

// Reads and writes of the DMA region one and two edges before rst_bus rises, offered on its first,
// a middle and its last edge and on the first edge after it, and accesses to the global and ARP
// regions in the middle of rst_bus and two edges before it
task automatic test_dma_register_bus_reset();
  localparam bit [19:0] ARP_ENTRY7_IP = MST_REG_ARP + 20'h070;
  axil.max_timeouts = 64;
  port_model_on = 1'b1;
  port_calibrate();
  port_case("global read in the middle of rst_bus", 1'b0, 3, REG_ID, 32'd0, 1'b0);
  port_case("ARP write in the middle of rst_bus", 1'b1, 3, ARP_ENTRY7_IP, 32'h0a0b_0c0d, 1'b0);
  port_case("ARP read in the middle of rst_bus", 1'b0, 3, ARP_ENTRY7_IP, 32'd0, 1'b0);
  port_case("global write two edges before rst_bus", 1'b1, -2, REG_RTO_MIN, 32'h0004_0000, 1'b0);
  port_case("ARP write one edge before rst_bus", 1'b1, -1, ARP_ENTRY7_IP, 32'h0102_0304, 1'b0);
  port_case("read on the first edge after rst_bus", 1'b0, PORT_HOLD, REG_DMA_CONTROL, 32'd0, 1'b1);
  port_case("write on the first edge after rst_bus", 1'b1, PORT_HOLD, REG_TX_SIZE, 32'd5, 1'b1);
  port_case("read one edge before rst_bus", 1'b0, -1, REG_TX_BASE_LO, 32'd0, 1'b1);
  port_case("write one edge before rst_bus", 1'b1, -1, REG_TX_BASE_LO, 32'h0009_abc0, 1'b1);
  port_case("read two edges before rst_bus", 1'b0, -2, REG_TX_BASE_LO, 32'd0, 1'b1);
  port_case("write two edges before rst_bus", 1'b1, -2, REG_TX_BASE_LO, 32'h0009_abc0, 1'b1);
  port_case("read on the first edge of rst_bus", 1'b0, 0, REG_TX_BASE_LO, 32'd0, 1'b1);
  port_case("read in the middle of rst_bus", 1'b0, 3, REG_TX_BASE_LO, 32'd0, 1'b1);
  port_case("read on the last edge of rst_bus", 1'b0, PORT_HOLD - 1, REG_TX_BASE_LO, 32'd0, 1'b1);
  port_case("write on the first edge of rst_bus", 1'b1, 0, REG_TX_BASE_LO, 32'h0009_abc0, 1'b1);
  port_case("write in the middle of rst_bus", 1'b1, 3, REG_TX_BASE_LO, 32'h0009_abc0, 1'b1);
  port_case("write on the last edge of rst_bus", 1'b1, PORT_HOLD - 1, REG_TX_BASE_LO, 32'h0009_abc0, 1'b1);
  $display("measured: %0d register responses judged by the model, %0d of them on their edge, %0d accesses outside it",
           port_model.answered, port_model.timed, port_model.unmodeled);

  // the block still opens a session after the ended accesses
  host_init();
  session_setup(0, 1'b0, 1'b0, 1'b0);
  session_open(0, 32'h6c00_0000);
endtask

task automatic run_bus_reset2(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rx_entries_bus_reset":       fork test_rx_entries_bus_reset(); join
    "host_descriptors_bus_reset": fork test_host_descriptors_bus_reset(); join
    "dma_register_bus_reset":     fork test_dma_register_bus_reset(); join
    default:                      found = 1'b0;
  endcase
endtask
