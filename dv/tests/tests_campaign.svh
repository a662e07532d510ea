// SEEDED CAMPAIGN

// Random template: FIX with ASCII fields, or up to four binary and ASCII fields with an
// optional balance slot placed 16 or more bytes after the last field.
function automatic mst_template random_template();
  mst_template t;
  int length, fields, cursor, room, width, scale, kind;
  bit balance;
  if ($urandom_range(9) < 2) begin
    int qty_width, price_width;
    qty_width = $urandom_range(4, 10);
    price_width = $urandom_range(6, 14);
    t = fix_template(qty_width, price_width, $urandom_range(0, 4));
    return t;
  end
  length = $urandom_range(6, 256);
  t = order_template(length, $urandom_range(8'h20, 8'h60));
  balance = (length >= 40) && ($urandom_range(1) == 1);
  room = balance ? length - 18 : length;
  fields = $urandom_range(1, 4);
  cursor = $urandom_range(0, 3);
  for (int i = 0; i < fields; i++) begin
    kind = $urandom_range(2);
    if (kind == MST_FK_ASCII) begin
      width = $urandom_range(3, 18);
      scale = $urandom_range(0, (width > 8) ? 6 : width - 2);
    end else begin
      width = 1 << $urandom_range(3);
      scale = 0;
    end
    if (cursor + width > room) break;
    add_field(t, i, cursor, 2'(kind), width, scale);
    if ($urandom_range(3) == 0 && t.field[i].limit > 1) t.field[i].limit = t.field[i].limit / 2;
    cursor += width + $urandom_range(0, 9);
  end
  if (t.field_count() == 0) add_field(t, 0, 0, MST_FK_BIN_BE, 1);
  if (balance) begin
    int last_end;
    last_end = 0;
    foreach (t.field[i]) if (t.field[i].valid && t.field[i].offset + t.field[i].width > last_end)
      last_end = t.field[i].offset + t.field[i].width;
    t.balance_en = 1'b1;
    t.balance_offset = $urandom_range(last_end + 16, length - 2);
  end
  return t;
endfunction

function automatic bit [63:0] campaign_value(mst_template t, int index);
  if ($urandom_range(99) < 3) return ($urandom_range(1) == 1) ? t.field[index].limit + 1 : -(t.field[index].limit + 1);
  return random_value(t, index);
endfunction

// PEER FRAMES INTO THE ENGINE

// The RX FIFO is not visible at the ports, so its occupancy is bounded from above: a segment with
// payload holds its slot and rows until the host has seen every byte up to its end, and one
// without payload holds its slot for CAMPAIGN_SETTLE edges. A segment that arrives while the bound
// leaves less than a small margin may have been dropped, and its ACK and window may not have been
// taken. A bare ACK whose SEQ lies at or above every payload delivered before it is inside the
// engine's window, so it is taken for certain when the FIFO had room.
localparam int CAMPAIGN_SETTLE     = 40;    // frame end on the pins to the engine's update, at most
localparam int CAMPAIGN_FIFO_SLOTS = 32;
localparam int CAMPAIGN_FIFO_ROWS  = 512;
localparam int CAMPAIGN_RX_LOG2    = 3;
localparam [19:0] CAMPAIGN_REG_CWND      = 20'h50;
localparam [19:0] CAMPAIGN_REG_FIFO_FULL = MST_REG_RX + 20'h148;
localparam [19:0] CAMPAIGN_REG_SUM_FULL  = MST_REG_RX + 20'h14C;

typedef struct {
  int        session;
  bit [31:0] seq_end;
  int        rows;
  bit        bare;
  longint    arrive;
} fifo_hold_t;

typedef struct {
  longint    apply_edge;
  int        session;
  bit [31:0] window;
  bit [31:0] ack;
  bit        certain;
} peer_update_t;

typedef struct {
  longint    at;
  bit [31:0] wnd_hi;
  bit [31:0] una_hi;
} window_log_t;

typedef struct {
  int        session;
  int        blocks;
  bit [31:0] seq_end;
  longint    release_edge;
} held_blocks_t;

// Peer payload not yet seen in host memory, by session, from SEQ rx_expect_seq
bytes_t      rx_expect[64];
bit [31:0]   rx_expect_seq[64];
int          rx_credit_pending[64];
bit          rx_broken[64];
longint      rx_host_bytes;
int          rx_host_entries;
int          rx_wraps;
int          rx_stalls;
int          rx_stalls_full;      // stalls after which the RX FIFO had dropped segments
int          rx_ring_full_seen;
bit          rx_host_stop;
longint      peer_bytes_queued;
int          squeezes;

fifo_hold_t   fifo_holds[$];
int           fifo_rows;
int           fifo_maybe_drops;
longint       fifo_swept;
peer_update_t peer_updates[$];

// send side of each session as the engine may hold it
bit           window_model_on;
bit [31:0]    wnd_lo[64];
bit [31:0]    wnd_hi[64];
bit [31:0]    una_lo[64];          // SND.UNA certainly reached
bit [31:0]    una_seen[64];        // highest ACK that may have been taken
bit [31:0]    data_end_in[64];     // end of the highest payload delivered
bit [31:0]    seq_top[64];
bit [31:0]    ack_top[64];
window_log_t  window_log[64][$];
longint       cw_lo[64];
longint       cw_hi[64];
int           smss[64];            // effective send MSS, the SMSS of RFC 5681
bit           loss_seen[64];
bit [31:0]    cw_counted[64];
held_blocks_t blocks_out[$];
bit           alone_at_arm[int];   // by order id: no older order of the session was undecided

// receive window that the engine shows
int           rx_quota[64];
longint       rx_credited[64];
bit [31:0]    window_shown[64];
bit           window_shown_valid[64];
int           rx_edge_checks;

// counts
int           window_starts_checked;
int           window_violations;
int           fallbacks_checked;
int           waiting_arms;

// Edges until the frame handed to the receive PCS now has left the pins, behind the frames queued
function automatic longint campaign_rx_backlog();
  longint pending;
  pending = pcs.stream_byte.size();
  foreach (pcs.rx_queue[i]) pending += ((pcs.rx_queue[i].size() < 60) ? 60 : pcs.rx_queue[i].size()) + 24;
  return pending;
endfunction

function automatic void fifo_sweep();
  for (int i = 0; i < fifo_holds.size(); i++) begin
    fifo_hold_t h;
    bit done;
    h = fifo_holds[i];
    if (edge_count < h.arrive + CAMPAIGN_SETTLE) continue;
    done = h.bare || seq_ge(rx_expect_seq[h.session], h.seq_end);
    if (!done) continue;
    fifo_rows -= h.rows;
    fifo_holds.delete(i);
    i--;
  end
  fifo_swept = edge_count;
endfunction

function automatic bit [31:0] possible_wnd_hi(int s);
  bit [31:0] w;
  w = wnd_hi[s];
  foreach (peer_updates[i]) if (peer_updates[i].session == s && peer_updates[i].window > w) w = peer_updates[i].window;
  return w;
endfunction

function automatic bit [31:0] possible_una_hi(int s);
  bit [31:0] a;
  a = una_seen[s];
  foreach (peer_updates[i]) if (peer_updates[i].session == s && seq_gt(peer_updates[i].ack, a)) a = peer_updates[i].ack;
  return a;
endfunction

function automatic void window_log_note(int s);
  window_log_t e;
  e.at = edge_count;
  e.wnd_hi = possible_wnd_hi(s);
  e.una_hi = possible_una_hi(s);
  if (window_log[s].size() > 0 && window_log[s][$].wnd_hi == e.wnd_hi && window_log[s][$].una_hi == e.una_hi) return;
  window_log[s].push_back(e);
  while (window_log[s].size() > 2 && window_log[s][1].at < edge_count - 40000) void'(window_log[s].pop_front());
endfunction

// Largest window and ACK that the engine may have held at some edge from 'from' to 'upto'
function automatic void logged_max(int s, longint from, longint upto, output bit [31:0] wnd, output bit [31:0] una);
  wnd = 0;
  una = una_lo[s];
  for (int i = 0; i < window_log[s].size(); i++) begin
    if (window_log[s][i].at > upto) break;
    if (window_log[s][i].at < from && i + 1 < window_log[s].size() && window_log[s][i+1].at <= from) continue;
    if (window_log[s][i].wnd_hi > wnd) wnd = window_log[s][i].wnd_hi;
    if (seq_gt(window_log[s][i].una_hi, una)) una = window_log[s][i].una_hi;
  end
endfunction

// Window and ACK of a peer frame, with whether the engine takes them for certain
function automatic void window_peer_frame(parsed_t p, int s, longint now, longint arrive, output bit certain);
  int rows;
  bit maybe_full, bare;
  peer_update_t u;
  if (now - fifo_swept >= 16) fifo_sweep();
  rows = (p.payload_len + 31) / 32;
  maybe_full = fifo_holds.size() + 1 > CAMPAIGN_FIFO_SLOTS - 2 || fifo_rows + rows > CAMPAIGN_FIFO_ROWS - 8;
  if (maybe_full) fifo_maybe_drops++;
  fifo_holds.push_back('{s, p.h.seq + 32'(p.payload_len), rows, p.payload_len == 0, arrive});
  fifo_rows += rows;
  bare = p.payload_len == 0 && !p.h.flags[MST_TCP_SYN] && !p.h.flags[MST_TCP_FIN] && !p.h.flags[MST_TCP_RST];
  certain = bare && !maybe_full && seq_ge(p.h.seq, data_end_in[s]) &&
            (seq_gt(p.h.seq, seq_top[s]) || (p.h.seq == seq_top[s] && seq_ge(p.h.ack, ack_top[s])));
  if (p.payload_len > 0 && seq_gt(p.h.seq + 32'(p.payload_len), data_end_in[s])) data_end_in[s] = p.h.seq + 32'(p.payload_len);
  if (seq_gt(p.h.seq, seq_top[s]) || (p.h.seq == seq_top[s] && seq_gt(p.h.ack, ack_top[s]))) begin
    seq_top[s] = p.h.seq;
    ack_top[s] = p.h.ack;
  end
  if (p.h.flags[MST_TCP_SYN] || p.h.flags[MST_TCP_RST] || !p.h.flags[MST_TCP_ACK]) return;
  u.apply_edge = arrive + CAMPAIGN_SETTLE;
  u.session = s;
  u.window = {16'd0, p.h.window} << peer.conn[s].wscale;
  u.ack = p.h.ack;
  u.certain = certain;
  peer_updates.push_back(u);
  window_log_note(s);
endfunction

// Updates whose latest edge has passed. The specification leaves the growth in slow start open, so
// the lower bound of cwnd is the initial window of RFC 5681 until an ACK may have been lost, and one
// SMSS after. Every ACK that may have advanced SND.UNA raises the upper bound by up to one SMSS, the
// most that RFC 5681 allows.
function automatic void window_settle();
  peer_update_t u;
  int s;
  while (peer_updates.size() > 0 && peer_updates[0].apply_edge <= edge_count) begin
    bit [31:0] una_before;
    u = peer_updates.pop_front();
    s = u.session;
    una_before = una_lo[s];
    if (u.certain) begin
      if (seq_gt(u.ack, una_lo[s])) begin
        una_lo[s] = u.ack;
        foreach (blocks_out[i])
          if (blocks_out[i].session == s && blocks_out[i].release_edge == 0 && seq_le(blocks_out[i].seq_end, u.ack))
            blocks_out[i].release_edge = edge_count + 1000;
      end
      wnd_lo[s] = u.window;
      wnd_hi[s] = u.window;
    end else begin
      if (u.window < wnd_lo[s]) wnd_lo[s] = u.window;
      if (u.window > wnd_hi[s]) wnd_hi[s] = u.window;
      cw_lo[s] = smss[s];
    end
    if (seq_gt(u.ack, cw_counted[s])) begin
      longint advance;
      bit [31:0] step;
      step = u.ack - una_before;
      advance = seq_gt(u.ack, una_before) ? longint'(step) : 0;
      cw_hi[s] += (advance < smss[s]) ? advance : longint'(smss[s]);
      cw_counted[s] = u.ack;
    end
    if (seq_gt(u.ack, una_seen[s])) una_seen[s] = u.ack;
    window_log_note(s);
  end
endfunction

// A retransmission means a timeout or a fast retransmit has happened. Afterwards cwnd is at least
// one SMSS and at most ssthresh plus the duplicates, with ssthresh = max(flight / 2, 2 SMSS).
function automatic void window_loss(int s);
  longint limit;
  bit [31:0] flight;
  loss_seen[s] = 1'b1;
  cw_lo[s] = smss[s];
  flight = sb.snd_nxt[s] - una_lo[s];
  limit = (seq_gt(sb.snd_nxt[s], una_lo[s]) ? longint'(flight) : 0) / 2 + 2048 + 8 * longint'(smss[s]);
  if (limit > cw_hi[s]) cw_hi[s] = limit;
endfunction

// Usable window as the specification gives it, at most, with the window and ACK that the engine
// may have held around edge 'at' and SND.NXT = seq
function automatic longint usable_hi(int s, longint from, longint upto, bit [31:0] seq);
  bit [31:0] wnd, una;
  bit [31:0] ahead;
  longint flight;
  logged_max(s, from, upto, wnd, una);
  ahead = seq - una;
  flight = seq_gt(seq, una) ? longint'(ahead) : 0;
  return (flight >= wnd) ? 0 : wnd - flight;
endfunction

// Largest window the engine may take from now on: settled, delivered, queued at the peer, or
// carried by the peer's next frames
function automatic bit [31:0] window_ceiling(int s);
  bit [31:0] w;
  w = possible_wnd_hi(s);
  foreach (peer.out_queue[i])
    if (peer.out_queue[i].session == s && peer.out_queue[i].frame.size() > 54) begin
      parsed_t p;
      p = parse_frame(peer.out_queue[i].frame);
      if (p.ok && ({16'd0, p.h.window} << peer.conn[s].wscale) > w) w = {16'd0, p.h.window} << peer.conn[s].wscale;
    end
  if (({16'd0, peer.conn[s].window} << peer.conn[s].wscale) > w) w = {16'd0, peer.conn[s].window} << peer.conn[s].wscale;
  return w;
endfunction

// Edge after which every order armed before o, on any session, has left the wire or ended, or -1
// while one has not. Orders of different sessions start oldest first, so o has its turn only then.
function automatic longint older_orders_done(mst_order o);
  longint last;
  last = o.arm_edge;
  for (int s = 0; s < 64; s++)
    for (int i = 0; i < sb.session_orders[s].size(); i++) begin
      mst_order x;
      bit ended;
      x = sb.session_orders[s][i];
      if (x == o || x.arm_edge >= o.arm_edge) continue;
      ended = 1'b0;
      foreach (sb.finals[k])
        if (sb.finals[k].order == x) begin
          ended = 1'b1;
          if (sb.finals[k].status.at_edge > last) last = sb.finals[k].status.at_edge;
        end
      if (x.end_edge >= 0) begin
        ended = 1'b1;
        if (x.end_edge > last) last = x.end_edge;
      end
      if (!ended) return -1;
    end
  return last;
endfunction

// The oldest order of s that has not started is certainly waiting for its window: its turn has
// come (every older order has left the wire, the commit is in and there is no abort, and a frame
// time has passed for the link to come free), and the window it may meet has been shorter than
// its template since its ARM and stays so.
function automatic bit certainly_waiting(int s);
  mst_order o;
  bit [31:0] wnd, una;
  int length;
  longint turn;
  o = null;
  for (int i = 0; i < sb.session_orders[s].size(); i++)
    if (sb.session_orders[s][i].start_edge < 0) begin
      o = sb.session_orders[s][i];
      break;
    end
  if (o == null || !sb.sendable[s]) return 1'b0;
  if (o.abort_edge >= 0 || o.reset_edge >= 0 || o.commit_edge < 0 || sb.commit_short(o)) return 1'b0;
  foreach (o.range_bad[i]) if (o.present[i] && o.range_bad[i]) return 1'b0;
  foreach (sb.finals[i]) if (sb.finals[i].order == o) return 1'b0;
  turn = older_orders_done(o);
  if (turn < 0) return 1'b0;
  if (o.commit_edge > turn) turn = o.commit_edge;
  if (edge_count < turn + 250) return 1'b0;
  length = sb.tmpl[s][o.tmpl].length();
  logged_max(s, o.arm_edge - 16, edge_count, wnd, una);
  return wnd < length && window_ceiling(s) < length;
endfunction

bit fallback_expected[int];   // by order id: speculative order that met a short window at its turn
int fallbacks_tried;

// Judged orders: blocks kept until SND.UNA passes them, the usable window at the start, and the
// fall back of a speculative order that met a short window at its turn
function automatic void window_judged();
  final_t f;
  mst_order o;
  int s, length;
  bit [31:0] wnd, una;
  while (sb.judged.size() > 0) begin
    f = sb.judged.pop_front();
    o = f.order;
    s = o.session;
    length = sb.tmpl[s][o.tmpl].length();
    foreach (placed_open[i])
      if (placed_open[i].order == o) begin
        if (sb.abort_phase(o) == placed_open[i].phase) placed_landed[placed_open[i].phase]++;
        placed_open.delete(i);
        break;
      end
    if (f.status.code == MST_ST_SENT) begin
      longint usable;
      blocks_out.push_back('{s, sb.order_blocks(length), o.seq + 32'(length), 0});
      if (seq_le(o.seq + 32'(length), una_lo[s])) blocks_out[$].release_edge = edge_count + 1000;
      usable = usable_hi(s, o.start_edge - 16, o.start_edge, o.seq);
      window_starts_checked++;
      if (usable < length) begin
        window_violations++;
        tb_error($sformatf("session %0d: order id %0d of %0d bytes started on edge %0d with a usable window of at most %0d",
                           s, o.order_id, length, o.start_edge, usable));
      end
    end
    if (o.speculative && alone_at_arm.exists(o.order_id) && alone_at_arm[o.order_id] && o.start_edge > o.arm_edge + 300) begin
      logged_max(s, o.arm_edge - 16, o.arm_edge + 300, wnd, una);
      if (wnd < length && o.reset_edge < 0) begin
        fallbacks_checked++;
        if (o.start_edge >= 0 && (o.commit_edge < 0 || o.start_edge <= o.commit_edge))
          tb_error($sformatf("session %0d: speculative order id %0d met a window of at most %0d bytes at its turn and started on edge %0d, commit on edge %0d",
                             s, o.order_id, wnd, o.start_edge, o.commit_edge));
      end
    end
    if (alone_at_arm.exists(o.order_id)) alone_at_arm.delete(o.order_id);
    if (fallback_expected.exists(o.order_id)) begin
      fallbacks_checked++;
      if (o.start_edge >= 0 && (o.commit_edge < 0 || o.start_edge <= o.commit_edge))
        tb_error($sformatf("session %0d: speculative order id %0d fell back at its turn but started on edge %0d, commit on edge %0d",
                           s, o.order_id, o.start_edge, o.commit_edge));
      if (f.status.code != MST_ST_SENT)
        tb_error($sformatf("session %0d: speculative order id %0d that fell back ended with status %0d", s, o.order_id,
                           f.status.code));
      fallback_expected.delete(o.order_id);
    end
  end
  for (int i = 0; i < blocks_out.size(); i++)
    if (blocks_out[i].release_edge != 0 && blocks_out[i].release_edge <= edge_count) begin
      blocks_out.delete(i);
      i--;
    end
endfunction

// Blocks of the order reserve that may still be held: open orders and sent ones not yet acknowledged
function automatic int blocks_held();
  int n;
  n = 0;
  for (int s = 0; s < 64; s++)
    for (int i = 0; i < sb.session_orders[s].size(); i++) n += sb.order_blocks(sb.tmpl[s][sb.session_orders[s][i].tmpl].length());
  foreach (blocks_out[i]) n += blocks_out[i].blocks;
  return n;
endfunction

// Right edge of every ACK on the wire: never left of an earlier one and never past RCV.NXT plus
// the quota and the credit returned so far
function automatic void window_engine_frames();
  foreach (sb.kept[i]) begin
    parsed_t p;
    int s;
    bit [31:0] shown, limit;
    if (rtt_trace >= 0 || rtt_history_on) begin
      p = parse_frame(sb.kept[i].without_fcs());
      s = p.ok ? sb.session_of(p) : -1;
      if (s >= 0 && rtt_noted(s))
        rtt_note(s, $sformatf("rtt: edge %0d session %0d engine frame %0d to %0d, status %0d, SEQ %08h, %0d bytes, ACK %08h, flags %02h",
                 edge_count, s, sb.kept[i].start_edge, sb.kept[i].end_edge, sb.kept[i].status, p.h.seq,
                 p.payload_len, p.h.ack, p.h.flags));
    end
    if (sb.kept[i].status != FRAME_GOOD) continue;
    p = parse_frame(sb.kept[i].without_fcs());
    campaign_throttle_frame(p, sb.kept[i].start_edge);
    if (!p.ok || !p.h.flags[MST_TCP_ACK] || p.h.flags[MST_TCP_RST] || p.h.flags[MST_TCP_SYN]) continue;
    s = sb.session_of(p);
    if (s < 0 || rx_quota[s] == 0) continue;
    shown = p.h.ack + ({16'd0, p.h.window} << sb.cfg[s].wscale);
    limit = peer.conn[s].iss + 32'd1 + 32'(rx_quota[s]) + 32'(rx_credited[s]);
    rx_edge_checks++;
    if (seq_gt(shown, limit))
      tb_error($sformatf("session %0d: right edge %08h shown past RCV.NXT plus the space, %08h", s, shown, limit));
    if (window_shown_valid[s] && seq_lt(shown, window_shown[s]))
      tb_error($sformatf("session %0d: right edge moved left from %08h to %08h", s, window_shown[s], shown));
    if (!window_shown_valid[s] || seq_gt(shown, window_shown[s])) window_shown[s] = shown;
    window_shown_valid[s] = 1'b1;
  end
  sb.kept.delete();
endfunction

// RTT SAMPLES AGAINST THE MODEL

// One segment per session is timed, from the end of new data until an ACK covers it, and a
// retransmission cancels the timing. The edges seen here are a few cycles off those inside the
// engine, so the model keeps a set of hypotheses per session: each sample is taken as R0 - 2 to
// R0 + 2 ticks, new data that ends while the previous sample may still be on its way into the
// engine is both timed and not timed, and where no ACK has advanced for the minimum RTO, also in a
// gap that ended after the timing started, a timeout may have cancelled the timing, so the timing
// is both kept and dropped. A dropped timing may still run until the ACK reaches the engine, which
// can be hundreds of edges behind the receive PCS queue, so new data that ends before then is also
// both timed and not timed. A peer frame that the engine may not have taken (see above) both
// samples and does not. Reading SRTT and RTO keeps the hypotheses that match, and a read that
// matches none is an error.
typedef struct {
  rtt_state_t st;
  bit         timing;
  bit [31:0]  seq_end;
  longint     start_edge;
  longint     busy_until;   // the engine may not have taken the last sample before this edge
} rtt_hypothesis_t;

bit              rtt_on;
int              rtt_tick = 32;
bit [31:0]       rtt_rto_min = 50;
bit [31:0]       rtt_rto_max = 60000;
rtt_hypothesis_t rtt_hyps[64][$];
longint          rtt_settle[64];
bit [31:0]       rtt_highest_ack[64];
longint          rtt_ack_advanced[64];
longint          rtt_timeout_window_end[64];   // a timeout may have fired before this edge
int              rtt_unverified[64];
bit              rtt_lost[64];
int              rtt_samples;
int              rtt_verified;
int              rtt_reads;
int              rtt_most_hypotheses;
int              rtt_overflows;
bit              rtt_suspended[64];
longint          rtt_acked_edge[64];   // the engine has taken the ACK of rtt_acked_seq
bit [31:0]       rtt_acked_seq[64];    // highest certain ACK that covered all data sent before it
longint          rtt_data_edge[64];    // new data last ended
int              rtt_suspensions;
int              rtt_reseeds;
int              rtt_trace = -1;       // +TRACE_RTT=session prints the session's timing events
bit              rtt_history_on;       // +RTT_HISTORY keeps every session's recent events for a mismatch
string           rtt_history[64][$];

function automatic bit rtt_noted(int s);
  return s == rtt_trace || rtt_history_on;
endfunction

function automatic void rtt_note(int s, string line);
  if (s == rtt_trace) $display("%s", line);
  if (!rtt_history_on) return;
  rtt_history[s].push_back(line);
  if (rtt_history[s].size() > 120) void'(rtt_history[s].pop_front());
endfunction

function automatic longint rtt_ticks(longint at);
  return (at - time_base) / rtt_tick;
endfunction

function automatic void rtt_keep(ref rtt_hypothesis_t set[$], input rtt_hypothesis_t h);
  foreach (set[k]) if (set[k] == h) return;
  if (set.size() < 1024) set.push_back(h);
  else rtt_overflows++;
  if (set.size() > rtt_most_hypotheses) rtt_most_hypotheses = set.size();
endfunction

function automatic void rtt_show(int s, string what);
  if (!rtt_noted(s)) return;
  rtt_note(s, $sformatf("rtt: session %0d %s, %0d hypotheses", s, what, rtt_hyps[s].size()));
  for (int i = 0; i < rtt_hyps[s].size() && i < 6; i++)
    rtt_note(s, $sformatf("rtt:   S %0d V %0d RTO %0d timing %0b to %08h from edge %0d, busy until %0d", rtt_hyps[s][i].st.srtt,
             rtt_hyps[s][i].st.rttvar, rtt_hyps[s][i].st.rto, rtt_hyps[s][i].timing, rtt_hyps[s][i].seq_end,
             rtt_hyps[s][i].start_edge, rtt_hyps[s][i].busy_until));
endfunction

function automatic bit rtt_timeout_possible(int s, longint at);
  return at - rtt_ack_advanced[s] >= longint'(rtt_rto_min) * rtt_tick - 100;
endfunction

// A timing that started before an advancing ACK reached the engine may have been cancelled by a
// timeout in the gap ahead of that ACK
function automatic bit rtt_timeout_after(int s, longint start, longint at);
  return rtt_timeout_possible(s, at) || rtt_timeout_window_end[s] > start;
endfunction

// Called by the testbench glue on every edge
function automatic void rtt_service();
  tx_event_t e;
  rtt_hypothesis_t next[$], h;
  while (sb.tx_events.size() > 0) begin
    e = sb.tx_events.pop_front();
    if (rtt_noted(e.session))
      rtt_note(e.session, $sformatf("rtt: edge %0d session %0d %s ends at SEQ %08h, frame ended on edge %0d", edge_count,
               e.session, e.retransmit ? "retransmission" : "new data", e.seq_end, e.end_edge));
    if (window_model_on && e.retransmit) window_loss(e.session);
    if (!e.retransmit) rtt_data_edge[e.session] = e.end_edge;
    if (rtt_suspended[e.session]) continue;
    if (rtt_hyps[e.session].size() == 0) rtt_hyps[e.session].push_back('{default: 0});
    next = {};
    for (int i = 0; i < rtt_hyps[e.session].size(); i++) begin
      h = rtt_hyps[e.session][i];
      if (e.retransmit) h.timing = 1'b0;
      else if (h.timing && rtt_timeout_after(e.session, h.start_edge, e.end_edge)) begin
        rtt_keep(next, h);
        h.seq_end = e.seq_end;
        h.start_edge = e.end_edge - 4;
      end else if (!h.timing) begin
        if (e.end_edge - 4 < h.busy_until) rtt_keep(next, h);
        h.timing = 1'b1;
        h.seq_end = e.seq_end;
        h.start_edge = e.end_edge - 4;
      end
      rtt_keep(next, h);
    end
    if (next.size() > 256) begin
      if (rtt_noted(e.session)) rtt_note(e.session, $sformatf("rtt: edge %0d session %0d no longer followed", edge_count, e.session));
      rtt_suspended[e.session] = 1'b1;
      rtt_suspensions++;
      rtt_unverified[e.session] = 0;
      next = {};
    end
    rtt_hyps[e.session] = next;
    rtt_show(e.session, "after the frame");
  end
  if (window_model_on) begin
    window_settle();
    window_judged();
    window_engine_frames();
  end
endfunction

// Called by the testbench glue for every frame that the peer hands to the receive PCS
function automatic void rtt_peer_frame(bytes_t f, longint now);
  parsed_t p;
  int s;
  bit sampled, timeout_possible, certain;
  longint arrive;
  rtt_hypothesis_t next[$], h;
  p = parse_frame(f);
  if (!p.ok) return;
  s = int'(p.dst_port) - 40000;
  if (s < 0 || s >= 64 || p.src_port != 16'(9000 + s)) return;
  arrive = now + 12 + (longint'(f.size()) + campaign_rx_backlog()) / 8;
  certain = 1'b1;
  if (window_model_on) window_peer_frame(p, s, now, arrive, certain);
  if (!p.h.flags[MST_TCP_ACK]) return;
  sampled = 1'b0;
  timeout_possible = rtt_timeout_possible(s, arrive);
  if (certain && (seq_gt(p.h.ack, rtt_highest_ack[s]) || rtt_ack_advanced[s] == 0)) begin
    if (timeout_possible) rtt_timeout_window_end[s] = arrive;
    rtt_highest_ack[s] = p.h.ack;
    rtt_ack_advanced[s] = arrive;
  end
  if (certain && seq_ge(p.h.ack, sb.snd_nxt[s])) begin
    rtt_acked_seq[s] = p.h.ack;
    rtt_acked_edge[s] = arrive;
  end
  if (rtt_suspended[s]) return;
  if (rtt_noted(s))
    rtt_note(s, $sformatf("rtt: edge %0d session %0d ACK %08h%s, %0d hypotheses", now, s, p.h.ack, certain ? "" : " (may be lost)",
             rtt_hyps[s].size()));
  for (int i = 0; i < rtt_hyps[s].size(); i++) begin
    longint r0;
    h = rtt_hyps[s][i];
    if (!h.timing || !seq_ge(p.h.ack, h.seq_end)) begin
      rtt_keep(next, h);
      continue;
    end
    sampled = 1'b1;
    r0 = rtt_ticks(arrive) - rtt_ticks(h.start_edge);
    if (rtt_timeout_after(s, h.start_edge, arrive) || !certain) begin
      if (rtt_timeout_after(s, h.start_edge, arrive)) begin
        h.timing = 1'b0;
        h.busy_until = arrive + 48;
      end
      rtt_keep(next, h);
      h = rtt_hyps[s][i];
    end
    for (longint r = r0 - 2; r <= r0 + 2; r++) begin
      rtt_hypothesis_t n;
      if (r < 0) continue;
      n = h;
      n.st = rtt_update(h.st, 32'(r), rtt_rto_min, rtt_rto_max);
      n.timing = 1'b0;
      n.busy_until = arrive + 48;
      rtt_keep(next, n);
    end
  end
  // A run of frames that the engine may have lost multiplies the hypotheses. Past 256 the session
  // is no longer followed until it is seeded again, and its samples since the last read are not
  // counted.
  if (next.size() > 256) begin
    if (rtt_noted(s)) rtt_note(s, $sformatf("rtt: edge %0d session %0d no longer followed", now, s));
    rtt_suspended[s] = 1'b1;
    rtt_suspensions++;
    rtt_hyps[s] = {};
    rtt_unverified[s] = 0;
    return;
  end
  rtt_hyps[s] = next;
  rtt_show(s, "after the ACK");
  if (sampled) begin
    if (certain) begin
      rtt_samples++;
      rtt_unverified[s]++;
    end
    rtt_settle[s] = arrive + 188;
  end
endfunction

// RECEIVE RING

task automatic campaign_rx_entry(bit [15:0] index);
  bit [63:0] entry;
  int length, s;
  bit [7:0] flags;
  bit [31:0] seq;
  entry = rx_ring_addr + 64'(RX_ENTRY_BYTES) * (index & ((16'd1 << CAMPAIGN_RX_LOG2) - 1));
  length = {host_mem.peek(entry + 1), host_mem.peek(entry)};
  s = host_mem.peek(entry + 2);
  flags = host_mem.peek(entry + 3);
  for (int i = 0; i < 4; i++) seq[8*i+:8] = host_mem.peek(entry + 4 + i);
  rx_host_entries++;
  if (s >= 64 || length == 0 || length > RX_ENTRY_BYTES - RX_HEADER_BYTES || flags != 0) begin
    tb_error($sformatf("receive entry %0d: session %0d, length %0d, flags %02h", index, s, length, flags));
    return;
  end
  if (rx_broken[s]) return;
  if (seq != rx_expect_seq[s] || length > rx_expect[s].size()) begin
    tb_error($sformatf("session %0d: receive entry %0d holds %0d bytes from SEQ %08h, next expected %08h with %0d bytes sent",
                       s, index, length, seq, rx_expect_seq[s], rx_expect[s].size()));
    rx_broken[s] = 1'b1;
    return;
  end
  for (int i = 0; i < length; i++)
    if (host_mem.peek(entry + 16 + i) != rx_expect[s][i]) begin
      string seen, sent;
      seen = "";
      sent = "";
      for (int k = i; k < length && k < i + 8; k++) begin
        seen = {seen, $sformatf(" %02h", host_mem.peek(entry + 16 + k))};
        sent = {sent, $sformatf(" %02h", rx_expect[s][k])};
      end
      $display("receive entry %0d of %0d bytes:%s, peer sent:%s", index, length, seen, sent);
      tb_error($sformatf("session %0d: receive entry byte %0d at SEQ %08h differs from what the peer sent", s, i, seq + i));
      rx_broken[s] = 1'b1;
      return;
    end
  // Popped, not sliced: Verilator 5.052 keeps one byte of q[n:$] when n is the queue's size.
  repeat (length) void'(rx_expect[s].pop_front());
  rx_expect_seq[s] += length;
  rx_credit_pending[s] += length;
  rx_host_bytes += length;
endtask

// Entries up to the producer index, or some of them, then the consumer index and the credit
task automatic campaign_rx_poll(bit partial, bit all_credit);
  bit [31:0] prod;
  int n;
  axil.read_ok(REG_RX_PROD, prod);
  n = 16'(prod[15:0] - rx_cons);
  if (n > (1 << CAMPAIGN_RX_LOG2)) tb_error($sformatf("receive producer %0d is %0d entries ahead of the consumer", prod[15:0], n));
  if (n == (1 << CAMPAIGN_RX_LOG2)) rx_ring_full_seen++;
  if (partial && n > 1) n = $urandom_range(1, n);
  repeat (n) begin
    campaign_rx_entry(rx_cons);
    rx_cons++;
    if ((rx_cons & ((16'd1 << CAMPAIGN_RX_LOG2) - 1)) == 0) rx_wraps++;
  end
  if (n > 0) axil.write_ok(REG_RX_CONS, {16'd0, rx_cons});
  for (int s = 0; s < 64; s++)
    if (rx_credit_pending[s] > 0 && (all_credit || rx_credit_pending[s] >= 1460 || $urandom_range(3) == 0)) begin
      int bytes;
      bytes = rx_credit_pending[s];
      rx_credit_pending[s] = 0;
      rx_credited[s] += bytes;
      session_command(s, MST_CMD_CREDIT, bytes, 1'b0);
    end
endtask

// The host drains the ring at varied rates. About one poll in 60 is a stall long enough for the
// ring and the RX FIFO to fill.
task automatic campaign_rx_host();
  bit [31:0] drops_before, drops_after;
  while (!rx_host_stop) begin
    int pause;
    bit stall;
    stall = $urandom_range(59) == 0;
    pause = stall ? $urandom_range(6000, 16000) : $urandom_range(30, 500);
    if (stall) begin
      rx_stalls++;
      axil.read_ok(CAMPAIGN_REG_FIFO_FULL, drops_before);
    end
    repeat (pause) begin
      if (rx_host_stop) break;
      @(posedge clk);
    end
    if (stall) begin
      axil.read_ok(CAMPAIGN_REG_FIFO_FULL, drops_after);
      if (drops_after != drops_before) rx_stalls_full++;
    end
    campaign_rx_poll($urandom_range(3) == 0, 1'b0);
  end
endtask

// PEER PAYLOAD

bit campaign_source_stop;
bit campaign_peer_stop;

function automatic bytes_t peer_message();
  bytes_t b;
  int length, pick;
  pick = $urandom_range(99);
  length = (pick < 70) ? $urandom_range(1, 200) : (pick < 95) ? $urandom_range(200, 1460) : $urandom_range(1460, 6000);
  for (int i = 0; i < length; i++) b.push_back(8'($urandom_range(255)));
  return b;
endfunction

task automatic campaign_peer_source();
  while (!campaign_source_stop) begin
    int s;
    bytes_t b;
    wait_edges($urandom_range(40, 400));
    s = $urandom_range(63);
    if (peer.conn[s].state != PEER_ESTABLISHED || !sb.sendable[s]) continue;
    b = peer_message();
    peer.queue_data(s, b, edge_count);
    foreach (b[i]) rx_expect[s].push_back(b[i]);
    peer_bytes_queued += b.size();
  end
endtask

// One segment per edge at most, and none while four frames wait for the receive PCS
task automatic campaign_peer_pump();
  int next;
  next = 0;
  while (!campaign_peer_stop) begin
    @(negedge clk);
    if (pcs.rx_queue.size() >= 4) continue;
    for (int k = 0; k < 64; k++) begin
      int s;
      s = (next + k) % 64;
      if (peer.out_pending(s) && peer.pump(s, edge_count)) begin
        next = s + 1;
        break;
      end
    end
  end
endtask

// WINDOW SQUEEZES

// The peer closes its window on a session (0, 128 or 256 bytes with its scale of 7) for a few
// thousand edges, so that orders wait for the window and ARMs meet them
bit     squeezed[64];
longint squeeze_until[64];
bit     squeeze_pinned[64];
bit     campaign_squeeze_stop;

task automatic campaign_squeezes();
  while (!campaign_squeeze_stop) begin
    int active;
    wait_edges(100);
    active = 0;
    for (int s = 0; s < 64; s++) begin
      if (!squeezed[s]) continue;
      if (edge_count >= squeeze_until[s] && !squeeze_pinned[s]) begin
        squeezed[s] = 1'b0;
        peer.set_window(s, 16'hffff, edge_count);
      end else active++;
    end
    if (active < 2 && $urandom_range(24) == 0) begin
      int s;
      s = $urandom_range(63);
      if (squeezed[s] || peer.conn[s].state != PEER_ESTABLISHED || !sb.sendable[s]) continue;
      squeezed[s] = 1'b1;
      cw_lo[s] = smss[s];
      squeeze_until[s] = edge_count + $urandom_range(2000, 6000);
      squeezes++;
      peer.set_window(s, 16'($urandom_range(2) == 0 ? $urandom_range(1, 2) : 0), edge_count);
    end
  end
  for (int s = 0; s < 64; s++)
    if (squeezed[s]) begin
      squeezed[s] = 1'b0;
      peer.set_window(s, 16'hffff, edge_count);
    end
endtask

// SRTT and RTO of every session whose last sample has settled in the engine. A read during which
// a new sample was registered is not used, since the engine may not have taken that sample yet.
task automatic rtt_check_registers();
  bit [31:0] srtt, rto;
  rtt_hypothesis_t kept[$];
  longint settle;
  foreach (rtt_suspended[s]) if (rtt_suspended[s]) rtt_reseed(s);
  foreach (rtt_unverified[s]) begin
    if (rtt_unverified[s] == 0 || rtt_lost[s] || edge_count < rtt_settle[s]) continue;
    settle = rtt_settle[s];
    axil.read_ok(session_reg(s, REG_S_SRTT), srtt);
    axil.read_ok(session_reg(s, REG_S_RTO), rto);
    rtt_reads++;
    if (rtt_noted(s)) rtt_note(s, $sformatf("rtt: edge %0d session %0d SRTT %0d RTO %0d", edge_count, s, srtt, rto));
    if (rtt_settle[s] != settle || rtt_suspended[s]) continue;
    kept = {};
    for (int i = 0; i < rtt_hyps[s].size(); i++)
      if (rtt_hyps[s][i].st.valid ? ({1'b0, rtt_hyps[s][i].st.srtt} == srtt && rtt_hyps[s][i].st.rto == rto) : srtt == 0)
        kept.push_back(rtt_hyps[s][i]);
    if (kept.size() == 0) begin
      tb_error($sformatf("session %0d: SRTT %0d and RTO %0d match none of %0d model states after %0d samples", s, srtt, rto,
                         rtt_hyps[s].size(), rtt_unverified[s]));
      for (int i = 0; i < rtt_hyps[s].size(); i++)
        if (i < 8) $display("  model state %0d: S %0d V %0d RTO %0d", i, rtt_hyps[s][i].st.srtt, rtt_hyps[s][i].st.rttvar, rtt_hyps[s][i].st.rto);
      foreach (rtt_history[s][k]) $display("%s", rtt_history[s][k]);
      rtt_lost[s] = 1'b1;
      continue;
    end
    rtt_hyps[s] = kept;
    rtt_verified += rtt_unverified[s];
    rtt_unverified[s] = 0;
  end
endtask

// A suspended session is seeded again from SRTT and RTO once a certain ACK has covered all its data
// and nothing has been timed since, so that the engine times no segment. S is read directly and V
// is every value that gives the RTO read. An RTO at its maximum leaves V open and waits.
// The ACK is judged by its number against SND.NXT, not by its arrival edge against the end of the
// data, because an ACK that waits behind other frames in the receive PCS can reach the engine after
// new data that it does not cover has ended.
task automatic rtt_reseed(int s);
  bit [31:0] srtt, rto;
  longint base, low, high, data_edge;
  if (rtt_acked_edge[s] == 0 || !seq_ge(rtt_acked_seq[s], sb.snd_nxt[s]) || edge_count < rtt_acked_edge[s] + 300) return;
  data_edge = rtt_data_edge[s];
  axil.read_ok(session_reg(s, REG_S_SRTT), srtt);
  axil.read_ok(session_reg(s, REG_S_RTO), rto);

  // New data during the reads may already have been timed and sampled, and its ACK may still be on
  // its way to the engine, so the edges after the reads cannot tell that it is done.
  if (rtt_data_edge[s] != data_edge) return;
  rtt_hyps[s] = {};
  if (srtt == 0) rtt_hyps[s].push_back('{default: 0});
  else begin
    base = srtt >> 3;
    if (rto >= rtt_rto_max) return;
    if (rto > rtt_rto_min) begin
      low = rto - base;
      high = low;
    end else begin
      low = 0;
      high = rtt_rto_min - base;
    end
    if (low == 1) low = 0;
    for (longint v = low; v <= high; v++) begin
      rtt_hypothesis_t h;
      h = '{default: 0};
      h.st.valid = 1'b1;
      h.st.srtt = 31'(srtt);
      h.st.rttvar = 31'(v);
      h.st.rto = rto;
      rtt_hyps[s].push_back(h);
    end
  end
  if (rtt_hyps[s].size() == 0) return;
  if (rtt_noted(s))
    rtt_note(s, $sformatf("rtt: edge %0d session %0d seeded again from SRTT %0d RTO %0d, V %0d to %0d, acked on edge %0d, data ended on edge %0d",
             edge_count, s, srtt, rto, low, high, rtt_acked_edge[s], rtt_data_edge[s]));
  rtt_suspended[s] = 1'b0;
  rtt_reseeds++;
endtask

// Counter i of session s, both words, low word first so the value is not torn
task automatic counter_read(int s, int index, output longint value);
  bit [31:0] low, high;
  axil.read_ok(MST_REG_COUNTER + 20'(s * 64 + index * 8), low);
  axil.read_ok(MST_REG_COUNTER + 20'(s * 64 + index * 8 + 4), high);
  value = {16'd0, high[15:0], low};
endtask

// Peer stream against the committed bytes, up to keep bytes behind the peer's RCV.NXT. The bytes
// compared are then forgotten on both sides, which keeps the run's memory bounded. A margin of
// 32 KiB is kept because a retransmission may still reach back into it.
int unsigned campaign_stream_checked[64];
longint      campaign_bytes_compared;
int          stream_errors;

function automatic void stream_checkpoint(int unsigned keep);
  foreach (sb.committed[s]) begin
    int unsigned upto, n;
    if (peer.conn[s].stream_len <= campaign_stream_checked[s] + keep) continue;
    upto = peer.conn[s].stream_len - keep;
    n = upto - campaign_stream_checked[s];
    if (n > sb.committed[s].size()) begin
      tb_error($sformatf("session %0d: peer holds %0d bytes beyond the %0d committed", s, n, sb.committed[s].size()));
      n = sb.committed[s].size();
    end
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned offset;
      offset = campaign_stream_checked[s] + i;
      if (!peer.conn[s].stream.exists(offset) || peer.conn[s].stream[offset] != sb.committed[s][0]) begin
        tb_error($sformatf("session %0d: peer stream differs from the committed bytes at offset %0d", s, offset));
        stream_errors++;
        break;
      end
      peer.conn[s].stream.delete(offset);
      void'(sb.committed[s].pop_front());
    end
    campaign_bytes_compared += n;
    sb.stream_base[s] += n;
    campaign_stream_checked[s] += n;
  end
endfunction

// Template reloaded while frames sent from it may still be unacknowledged; any retransmission of
// them must carry the original bytes
task automatic campaign_reload(int s, int t);
  bit accepted;
  while (tag_in_driver(2'd0) || tag_in_driver(2'd1) || tag_in_driver(2'd2) || tag_in_driver(2'd3)) @(negedge clk);
  foreach (sb.open_order[k])
    while (sb.open_order[k] != null && sb.open_order[k].session == s && sb.open_order[k].tmpl == t) @(negedge clk);
  template_load(s, t, random_template(), accepted);
endtask

// Per-session model state once the session is open
function automatic void window_model_open(int s);
  bit [31:0] base;
  int syns;
  base = sb.snd_nxt[s];
  una_lo[s] = base;
  una_seen[s] = base;
  cw_counted[s] = base;
  wnd_lo[s] = 32'd65535;
  wnd_hi[s] = {16'd0, peer.conn[s].window} << peer.conn[s].wscale;
  data_end_in[s] = peer.conn[s].iss + 1;
  seq_top[s] = peer.conn[s].iss + 1;
  ack_top[s] = base;
  smss[s] = effective_send_mss(peer.conn[s].mss, sb.cfg[s].mss, peer.conn[s].ts_on);
  cw_lo[s] = initial_window(smss[s]);
  cw_hi[s] = cw_lo[s];
  foreach (sb.kept[i]) begin
    parsed_t p;
    p = parse_frame(sb.kept[i].without_fcs());
    if (p.ok && sb.session_of(p) == s && p.h.flags[MST_TCP_SYN]) syns++;
  end
  if (syns > 1) cw_lo[s] = smss[s];
  window_log[s].delete();
  window_log_note(s);
  rx_expect_seq[s] = peer.conn[s].iss + 1;
  rx_expect[s] = {};
  peer.conn[s].out_on = 1'b1;
endfunction

function automatic int free_tag();
  for (int t = 0; t < 4; t++) if (sb.open_order[t] == null && !tag_in_driver(2'(t))) return t;
  return -1;
endfunction

task automatic wait_free_tag(output int tag);
  longint waited;
  waited = 0;
  tag = free_tag();
  while (tag < 0 && waited < 400000) begin
    @(negedge clk);
    waited++;
    tag = free_tag();
  end
  if (tag < 0) tb_error("campaign: no tag freed within 400,000 edges");
endtask


// A speculative order without its commit on a session whose window is closed. Once its turn has
// passed with the window short, the window opens, and the order must still wait for the commit,
// which follows 400 edges later.
task automatic fallback_order(int s, int tag);
  mst_strat_beat b;
  mst_template tp;
  mst_order o;
  bit [31:0] wnd, una;
  longint done, waited;
  int t, n, k;
  t = $urandom_range(3);
  tp = sb.tmpl[s][t];
  n = tp.field_count();
  squeeze_pinned[s] = 1'b1;
  fallbacks_tried++;
  b = arm(2'(tag), s, t);
  k = 0;
  foreach (tp.field[i]) begin
    if (!tp.field[i].valid) continue;
    k++;
    b = field(2'(tag), s, i, random_value(tp, i));
  end
  wait_beat(b);
  @(negedge clk);
  o = sb.open_order[tag];
  waited = 0;
  done = -1;
  while (o != null && waited < 20000) begin
    done = older_orders_done(o);
    if (done >= 0 && edge_count >= done + 250 && edge_count >= b.accepted_edge + 250) break;
    @(negedge clk);
    waited++;
  end
  if (o != null && o == sb.open_order[tag] && o.start_edge < 0 && done >= 0) begin
    logged_max(s, o.arm_edge - 16, edge_count, wnd, una);
    if (wnd < tp.length() && window_ceiling(s) < tp.length()) fallback_expected[o.order_id] = 1'b1;
  end
  squeezed[s] = 1'b0;
  peer.set_window(s, 16'hffff, edge_count);
  squeeze_pinned[s] = 1'b0;
  wait_edges(400);
  b = ctrl(2'(tag), s, 1'b1, 1'b0);
  wait_beat(b);
endtask

// ARM on a session whose oldest order waits for its window, which must be refused with REJ_WAITING
task automatic waiting_arm(int s, int tag);
  mst_strat_beat b;
  squeeze_pinned[s] = 1'b1;
  sb.window_blocked[s] = 1'b1;
  b = arm(2'(tag), s, $urandom_range(3));
  wait_beat(b);
  repeat (3) @(negedge clk);
  sb.window_blocked[s] = 1'b0;
  squeeze_pinned[s] = 1'b0;
  waiting_arms++;
endtask

// Waits until the driver is empty and every open order has ended, other than those that wait for a
// squeezed window
task automatic wait_link_idle(inout int tag);
  bit busy;
  do begin
    busy = 1'b0;
    foreach (sb.open_order[i])
      if ((sb.open_order[i] != null && !squeezed[sb.open_order[i].session]) || tag_in_driver(2'(i))) busy = 1'b1;
    if (busy) @(negedge clk);
  end while (busy);
  wait_edges(40);
  if (sb.open_order[tag] != null || tag_in_driver(2'(tag))) wait_free_tag(tag);
endtask

// THROTTLED SESSIONS

// One session in four has its message-rate throttle on, with a random burst and period, and every
// second of them lets its host segments take tokens as well. The preparation of a host segment is
// not seen at the ports, so each host segment of such a session is posted to the model as a window
// from its doorbell to its start word, and the model is kept behind the oldest doorbell until that
// start word has been seen. Host segments that wait for tokens, several at a time, leave the
// state of such a session open beyond what the two ends of the windows cover, so its ARMs are not
// judged one by one. Its frames are bounded by the tokens that it can have had instead.
localparam int CAMPAIGN_THR_TICK = 64;

typedef struct {
  int     session;
  longint doorbell;
} thr_doorbell_t;

bit            thr_session[64];
bit            thr_host_session[64];
int            thr_burst[64];
int            thr_period[64];
thr_doorbell_t thr_doorbells[$];
int            thr_host_posted;
bit            thr_hosts_stop;

task automatic campaign_throttle_setup(int s);
  if (s % 4 != 1) return;
  thr_session[s] = 1'b1;
  thr_host_session[s] = s % 8 == 1;
  thr_burst[s] = ($urandom_range(9) < 6) ? $urandom_range(1, 3) : $urandom_range(4, 40);
  thr_period[s] = thr_host_session[s] ? $urandom_range(40, 120) : $urandom_range(8, 80);
  thr_setup(s, thr_burst[s], thr_period[s], thr_host_session[s]);
  sb.thr.unjudged[s] = thr_host_session[s];
endtask

// Start words of the good frames with new data of each THR_HOST session, orders and host segments
// alike, as the engine's frames are taken from the scoreboard
longint thr_frame_starts[64][$];
bit     thr_frame_seen[64][bit [31:0]];

function automatic void campaign_throttle_frame(parsed_t p, longint start_edge);
  int s;
  if (!p.ok || p.payload_len == 0) return;
  s = sb.session_of(p);
  if (s < 0 || !thr_host_session[s] || thr_frame_seen[s].exists(p.h.seq)) return;
  thr_frame_seen[s][p.h.seq] = 1'b1;
  thr_frame_starts[s].push_back(start_edge);
endfunction

// Such frames never outnumber the burst and the refill visits made by their start word, wherever
// the preparations fell
function automatic void campaign_throttle_bounds(output int checked);
  checked = 0;
  foreach (sb.kept[i]) if (sb.kept[i].status == FRAME_GOOD) campaign_throttle_frame(parse_frame(sb.kept[i].without_fcs()), sb.kept[i].start_edge);
  foreach (thr_frame_starts[s]) begin
    int v;
    if (!thr_host_session[s]) continue;
    thr_frame_starts[s].sort();
    v = 0;
    foreach (thr_frame_starts[s][i]) begin
      while (v < sb.thr.early.refill_edges[s].size() && sb.thr.early.refill_edges[s][v] <= thr_frame_starts[s][i]) v++;
      if (i + 1 > thr_burst[s] + v) begin
        tb_error($sformatf("session %0d: %0d frames with new data by edge %0d, at most %0d tokens by then", s, i + 1,
                           thr_frame_starts[s][i], thr_burst[s] + v));
        break;
      end
      checked++;
    end
  end
endfunction

function automatic void thr_hold_update();
  thr_hold = -1;
  foreach (thr_doorbells[i]) if (thr_hold < 0 || thr_doorbells[i].doorbell < thr_hold) thr_hold = thr_doorbells[i].doorbell;
endfunction

// Called right after the doorbell write of a host segment returns
function automatic void campaign_throttle_doorbell(int s);
  if (!thr_host_session[s]) return;
  thr_doorbells.push_back('{s, thr_b_rise});
  thr_hold_update();
endfunction

// Each first transmission of a host segment of a THR_HOST session closes the window of the oldest
// doorbell of that session
task automatic campaign_throttle_hosts();
  while (!thr_hosts_stop) begin
    @(negedge clk);
    #0.6;
    while (sb.host_starts.size() > 0) begin
      host_start_t h;
      h = sb.host_starts.pop_front();
      if (!thr_host_session[h.session]) continue;
      foreach (thr_doorbells[i])
        if (thr_doorbells[i].session == h.session) begin
          thr_host_frame(h.session, thr_doorbells[i].doorbell, h.start_edge);
          thr_host_posted++;
          thr_doorbells.delete(i);
          break;
        end
    end
    thr_hold_update();
  end
endtask

// Statuses and counts of every throttled session against the model, and THR_TOKENS read back
task automatic campaign_throttle_check();
  int tokens, sessions_on, host_sessions, refused, open_sessions, bounded;
  int undecided[64], predicted[64];
  sessions_on = 0;
  host_sessions = 0;
  refused = 0;
  open_sessions = 0;
  if (thr_doorbells.size() != 0) tb_error($sformatf("%0d host segments of THR_HOST sessions never seen on the wire", thr_doorbells.size()));
  thr_doorbells.delete();
  thr_hold = -1;
  throttle_advance(edge_count - 1);
  foreach (undecided[s]) begin
    undecided[s] = 0;
    predicted[s] = 0;
  end
  foreach (sb.thr.arm_session[key]) begin
    thr_result_t r;
    r = sb.thr.result(key);
    if (r == THR_UNDETERMINED) undecided[sb.thr.arm_session[key]]++;
    if (r == THR_THROTTLED) predicted[sb.thr.arm_session[key]]++;
  end

  // Counts are compared on sessions whose ARMs the model all decided. The model's state follows
  // the engine's status after a mismatch, so its refusals are counted from its own outcomes.
  for (int s = 0; s < 64; s++) begin
    int sent, throttled_seen;
    if (!thr_session[s]) begin
      if (sb.session_outcomes[s][MST_ST_REJ_THROTTLED] != 0)
        tb_error($sformatf("session %0d: %0d ARMs REJ_THROTTLED with the throttle off", s, sb.session_outcomes[s][MST_ST_REJ_THROTTLED]));
      continue;
    end
    sessions_on++;
    if (thr_host_session[s]) host_sessions++;
    sent = sb.session_outcomes[s][MST_ST_SENT];
    throttled_seen = sb.session_outcomes[s][MST_ST_REJ_THROTTLED];
    refused += throttled_seen;
    $display("campaign: session %0d burst %0d period %0d%0s: SENT %0d, REJ_THROTTLED %0d, model %0d, %0d ARMs open", s,
             thr_burst[s], thr_period[s], thr_host_session[s] ? " THR_HOST" : "", sent, throttled_seen, predicted[s], undecided[s]);
    if (thr_host_session[s] || undecided[s] != 0 || sb.thr.early.spent[s] != sb.thr.late.spent[s]) open_sessions++;
    else begin
      if (sent != sb.thr.early.spent[s])
        tb_error($sformatf("session %0d: %0d orders SENT, the model spent %0d tokens", s, sent, sb.thr.early.spent[s]));
      if (throttled_seen != predicted[s])
        tb_error($sformatf("session %0d: %0d ARMs REJ_THROTTLED, model %0d", s, throttled_seen, predicted[s]));
    end
    if (!thr_host_session[s]) thr_read_tokens(s, tokens, "THR_TOKENS at the end of the campaign");
    else begin
      bit [31:0] value;
      axil.read_ok(session_reg(s, REG_S_THR_TOKENS), value);
      if (value > thr_burst[s]) tb_error($sformatf("session %0d: THR_TOKENS %0d above the burst of %0d", s, value, thr_burst[s]));
    end
  end
  campaign_throttle_bounds(bounded);
  $display("campaign: %0d throttled sessions (%0d with THR_HOST), %0d ARMs REJ_THROTTLED, %0d host segments of THR_HOST sessions posted to the model, %0d frames of THR_HOST sessions within their tokens, %0d of their ARMs not judged, %0d ARMs of other sessions undetermined, the counts of %0d sessions not compared",
           sessions_on, host_sessions, refused, thr_host_posted, bounded, sb.thr.skipped, sb.thr.undetermined, open_sessions);
  if (bounded == 0) tb_error("no frame of a THR_HOST session was bounded");
  if (refused == 0) tb_error("no ARM of a throttled session was refused");
  if (thr_host_posted == 0) tb_error("no host segment of a THR_HOST session was sent");
endtask

// ABORTS PLACED ON EACH PHASE

// Random aborts seldom fall on the start edge or the decision edge, so every PLACED_EVERY orders
// an abort is placed in one phase of a frame, the five phases in turn. The order is speculative,
// on an idle link with its window certainly open, and its fields go on the edges after the ARM, so
// its start word leaves three edges after the ARM, where the start-edge abort is aimed. The other
// aborts follow the start word as it is seen. Payload and decision-edge aborts wait until the
// frame's ports, IPv4 length and SEQ show that it is the order's own, and the template is long
// enough to leave time for that. A host segment, retransmission or ACK can still take the link
// first, so an abort that the scoreboard finds in another phase is placed again on a new order,
// up to PLACED_TRIES orders a turn.
localparam int PLACED_EVERY  = 200;
localparam int PLACED_TRIES  = 8;
localparam int PLACED_MARGIN = 12;   // edges from the start word to the decision, at least

typedef struct {
  mst_order order;
  int       phase;
} placed_abort_t;

int            placed_next = PLACED_EVERY / 2;
int            placed_next_phase;
int            placed_aborts[5];    // by phase aimed at
int            placed_landed[5];
int            placed_unseen;       // no start word of the order found in time
int            placed_skipped;      // turns with no suitable session
placed_abort_t placed_open[$];

// Every field in time when sent on the edges right after the ARM, with the start three edges
// after the ARM, in either lane
function automatic bit placed_template_fits(int s, int t);
  mst_template tp;
  int k;
  if (!sb.tmpl_valid[s][t]) return 1'b0;
  tp = sb.tmpl[s][t];
  if (tp.field_count() == 0 || commit_deadline(sb.cfg[s], tp.length(), 1'b0) < PLACED_MARGIN) return 1'b0;
  k = 0;
  foreach (tp.field[i]) begin
    if (!tp.field[i].valid) continue;
    k++;
    if (k > 3 + field_deadline(sb.cfg[s], tp, i, 1'b0) || k > 3 + field_deadline(sb.cfg[s], tp, i, 1'b1)) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic bit placed_window_open(int s, int length);
  bit [31:0] flight;
  longint usable;
  flight = sb.snd_nxt[s] - una_lo[s];
  usable = (longint'(wnd_lo[s]) < cw_lo[s]) ? longint'(wnd_lo[s]) : cw_lo[s];
  return usable - longint'(flight) >= length;
endfunction

// No frame on the wire, and no host segment queued but on a squeezed session
function automatic bit placed_wire_quiet();
  if (pcs.tx_starts.size() > 0 && pcs.tx_starts[$].end_edge == 0) return 1'b0;
  foreach (sb.host_queue[s]) if (sb.host_queue[s].size() > 0 && !squeezed[s]) return 1'b0;
  return 1'b1;
endfunction

function automatic bit placed_pick(output int session, output int template_id);
  int first, offset;
  first = $urandom_range(63);
  offset = $urandom_range(3);
  for (int i = 0; i < 64; i++) begin
    int s;
    s = (first + i) % 64;
    if (!sb.spec_built || !sb.spec_mode[s] || !sb.sendable[s] || squeezed[s] || sb.session_orders[s].size() != 0 ||
        sb.host_queue[s].size() != 0 || thr_session[s])
      continue;
    for (int j = 0; j < 4; j++) begin
      int t;
      t = (offset + j) % 4;
      if (!placed_template_fits(s, t) || !placed_window_open(s, sb.tmpl[s][t].length())) continue;
      if (blocks_held() + sb.order_blocks(sb.tmpl[s][t].length()) > 1024 - 48) continue;
      session = s;
      template_id = t;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// 1 when the frame's ports, IPv4 length and SEQ are those of the order, 0 when they are not, and
// -1 while they have not all left
function automatic int placed_frame_is(mst_wire_frame w, int s, int length);
  mst_session_cfg k;
  int ip, tcp;
  bit [31:0] seq;
  k = sb.cfg[s];
  ip = eth_header_len(k);
  tcp = ip + MST_IP_HDR;
  if (w.data.size() < tcp + 8) return (w.end_edge > 0) ? 0 : -1;
  for (int i = 0; i < 4; i++) seq[31-8*i-:8] = w.data[tcp+4+i];
  if ({w.data[tcp], w.data[tcp+1]} != k.local_port || {w.data[tcp+2], w.data[tcp+3]} != k.peer_port) return 0;
  if ({w.data[ip+2], w.data[ip+3]} != 16'(payload_position(k) - ip + length)) return 0;
  return (seq == sb.snd_nxt[s]) ? 1 : 0;
endfunction

task automatic placed_order(inout int tag, input int phase, output bit placed, output bit landed);
  mst_strat_beat first, b;
  mst_template tp;
  mst_order o;
  longint at;
  int s, t, n, k, seen, waited, landed_before;
  placed = 1'b0;
  landed = 1'b0;
  landed_before = placed_landed[phase];
  wait_link_idle(tag);
  if (tag < 0) return;
  waited = 0;
  while (waited < 2000 && !placed_wire_quiet()) begin
    @(negedge clk);
    waited++;
  end
  if (sb.open_order[tag] != null || tag_in_driver(2'(tag))) wait_free_tag(tag);
  if (tag < 0) return;
  if (!placed_pick(s, t)) begin
    placed_skipped++;
    return;
  end
  placed = 1'b1;
  placed_aborts[phase]++;
  tp = sb.tmpl[s][t];
  n = tp.field_count();
  seen = pcs.tx_starts.size();

  // ARM with its abort, or ARM and fields with the start-edge abort riding on the beat three
  // edges after the ARM, or ARM and fields with the commit on the last
  at = edge_count + 2;
  first = beat(MST_OP_ARM, 2'(tag), s, t, 0, 64'd0, 1'b0, phase == 0, at);
  b = first;
  k = 0;
  if (phase > 0)
    foreach (tp.field[i]) begin
      if (!tp.field[i].valid) continue;
      k++;
      b = field(2'(tag), s, i, random_value(tp, i), at + k, phase > 1 && k == n, phase == 1 && k == 3);
      if (phase == 1 && k == 3) break;
    end
  if (phase == 1 && k < 3) b = ctrl(2'(tag), s, 1'b0, 1'b1, at + 3);
  wait_beat(first);
  @(negedge clk);
  o = null;
  for (int i = 0; i < sb.session_orders[s].size(); i++)
    if (sb.session_orders[s][i].arm_edge == first.accepted_edge) o = sb.session_orders[s][i];
  if (o == null) return;
  placed_open.push_back('{o, phase});
  wait_beat(b);
  if (phase >= 2) placed_abort_on_start(tag, phase, o, s, tp.length(), first.accepted_edge, seen);

  // the scoreboard judges the order
  waited = 0;
  while (waited < 4000 && placed_landed[phase] == landed_before && placed_pending(o)) begin
    @(negedge clk);
    waited++;
  end
  landed = placed_landed[phase] != landed_before;
endtask

function automatic bit placed_pending(mst_order o);
  foreach (placed_open[i]) if (placed_open[i].order == o) return 1'b1;
  return 1'b0;
endfunction

// The start word of the order, then the abort in the phase after it
task automatic placed_abort_on_start(int tag, int phase, mst_order o, int s, int length, longint arm_edge, int seen);
  mst_strat_beat b;
  mst_wire_frame w;
  longint aim;
  int found, waited;
  found = 0;
  waited = 0;
  while (found == 0 && waited < 4000 && sb.open_order[tag] == o) begin
    while (found == 0 && seen < pcs.tx_starts.size()) begin
      int verdict;
      w = pcs.tx_starts[seen];
      verdict = (w.start_edge <= arm_edge) ? 0 : (phase == 2) ? 1 : placed_frame_is(w, s, length);
      if (verdict < 0) break;
      if (verdict == 0) seen++;
      else found = 1;
    end
    if (found == 0) begin
      @(negedge clk);
      waited++;
    end
  end
  if (found == 0) begin
    placed_unseen++;
    return;
  end
  case (phase)
    2:       aim = w.start_edge + 3;
    3:       aim = w.start_edge + commit_deadline(sb.cfg[s], length, w.lane4) - 1;
    default: aim = w.start_edge + commit_deadline(sb.cfg[s], length, w.lane4);
  endcase
  if (aim < edge_count + 2) begin
    placed_unseen++;
    return;
  end
  b = ctrl(2'(tag), s, 1'b0, 1'b1, aim);
  wait_beat(b);
endtask

task automatic test_campaign();
  localparam int TEMPLATES = 4;
  int frames, sessions, s, t, tag, n, k, issued, next_report, next_check, reloads, aborts_drawn[4], hosts;
  int abort_kind, abort_field, abort_aim;
  longint engine_retransmits, value, throttled, peer_resent, peer_timeouts;
  bit commit_on_fields;
  bit [31:0] register_value, fifo_full, summary_full;
  mst_template tp;
  mst_strat_beat b, first;
  longint at;
  int fd;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 100000;
  sessions = 64;
  timeout_edges = 6000000 + longint'(frames) * 400;
  check_streams = 1'b0;

  // the peer impairs both directions
  peer.delay_edges = 20;
  peer.delay_jitter = 40;
  peer.duplicate_percent = 2;
  peer.reorder_percent = 3;
  peer.drop_out_percent = 1;
  peer.drop_in_percent = 1;
  peer.delay_in_edges = 4;
  peer.delay_in_jitter = 30;
  peer.duplicate_in_percent = 2;
  peer.reorder_in_percent = 3;
  peer.out_rto_edges = 3000;
  peer.out_rto_limit = 12000;

  throttle_on();
  sb.thr.undetermined_ok = 1'b1;
  sb.keep_host_starts = 1'b1;
  host_init();
  host_timers(rtt_tick, 1000, 100, rtt_rto_min, rtt_rto_max);
  axil.write_ok(REG_DELACK_TICKS, 32'd8);
  thr_tick_write(CAMPAIGN_THR_TICK);
  host_rings_setup(6, CAMPAIGN_RX_LOG2, 2, DMA_TX_RING | DMA_RX_RING);
  sb.keep_judged = 1'b1;
  sb.keep_frames = 1'b1;
  sb.keep_tx_events = 1'b1;
  rtt_on = 1'b1;
  void'($value$plusargs("TRACE_RTT=%d", rtt_trace));
  rtt_history_on = $test$plusargs("RTT_HISTORY");
  for (s = 0; s < sessions; s++) begin
    session_setup(s, $urandom_range(1), $urandom_range(1), $urandom_range(1));
    case ($urandom_range(2))
      0: rx_quota[s] = 6144;
      1: rx_quota[s] = 16384;
      default: rx_quota[s] = 65536;
    endcase
    axil.write_ok(session_reg(s, REG_S_QUOTA), rx_quota[s]);
    for (t = 0; t < TEMPLATES; t++) begin
      bit accepted;
      template_load(s, t, random_template(), accepted);
    end
    campaign_throttle_setup(s);
    // every session crosses 2^32 within its first 150 KB. A lost SYN or SYN-ACK costs an RTO
    // of 100 ticks and then its doubling, so the open may take several of them.
    session_open(s, 32'hffff_ffff - $urandom_range(1000, 150000), 20 * 100 * rtt_tick);
  end
  for (s = 0; s < sessions; s++) window_model_open(s);
  window_model_on = 1'b1;
  wait_edges(100);

  fork
    campaign_rx_host();
    campaign_peer_source();
    campaign_peer_pump();
    campaign_squeezes();
    campaign_throttle_hosts();
  join_none

  // orders on free tags, beats as fast as the port takes them
  issued = 0;
  reloads = 0;
  hosts = 0;
  throttled = 0;
  next_report = 10000;
  next_check = 2000;
  while (sb.order_frames < frames) begin
    wait_free_tag(tag);
    if (tag < 0) break;

    // now and then an ARM meets an order that waits for its window
    if ($urandom_range(2) == 0) begin
      int waiting;
      waiting = -1;
      for (int i = 0; i < sessions; i++) if (squeezed[i] && certainly_waiting(i)) waiting = i;
      if (waiting >= 0) begin
        waiting_arm(waiting, tag);
        issued++;
        continue;
      end
    end

    // now and then a speculative order meets a closed window at its turn
    if (fallbacks_tried * 300 < issued && $urandom_range(9) == 0) begin
      int closed;
      closed = -1;
      for (int i = 0; i < sessions; i++)
        if (squeezed[i] && sb.spec_mode[i] && sb.spec_built && sb.session_orders[i].size() == 0 && window_ceiling(i) == 0 &&
            !thr_session[i])
          closed = i;
      if (closed >= 0) begin
        fallback_order(closed, tag);
        issued++;
        continue;
      end
    end

    // now and then an abort placed in the next phase in turn
    if (issued >= placed_next) begin
      bit placed, landed;
      int tries;
      placed_next += PLACED_EVERY;
      tries = 0;
      do begin
        placed_order(tag, placed_next_phase, placed, landed);
        if (placed) tries++;
      end while (tag >= 0 && placed && !landed && tries < PLACED_TRIES);
      if (tag < 0) break;
      if (tries > 0) begin
        placed_next_phase = (placed_next_phase + 1) % 5;
        issued += tries;
        continue;
      end
    end

    do s = $urandom_range(sessions - 1); while (sb.waiting_order(s));
    t = $urandom_range(TEMPLATES - 1);
    tp = sb.tmpl[s][t];
    n = tp.field_count();

    // the order reserve must not run dry, since the model cannot tell when the engine frees blocks
    while (blocks_held() + sb.order_blocks(tp.length()) > 1024 - 48) begin
      @(negedge clk);
      throttled++;
    end

    // Abort on the ARM, on a field beat, or by a CTRL aimed from the ARM to a few edges past the
    // decision. The link is let go idle first for a CTRL abort, so that the start and the decision
    // fall near their idle-link edges and the abort lands in every phase of the frame. Orders that
    // wait for a squeezed window are not waited for.
    abort_kind = $urandom_range(999);
    abort_kind = (abort_kind < 15) ? 1 : (abort_kind < 30) ? 2 : (abort_kind < 70) ? 3 : 0;
    if (abort_kind == 3 && squeezed[s]) abort_kind = 0;
    abort_field = $urandom_range(1, (n > 0) ? n : 1);
    commit_on_fields = abort_kind != 3 || $urandom_range(3) != 0;
    if (abort_kind == 3) begin
      wait_link_idle(tag);
      if (tag < 0) break;
    end
    at = edge_count + 2;
    if (abort_kind != 0) aborts_drawn[abort_kind]++;
    b = beat(MST_OP_ARM, 2'(tag), s, t, 0, 64'd0, 1'b0, abort_kind == 1, at);
    first = b;
    k = 0;
    if (abort_kind != 1)
      foreach (tp.field[i]) begin
        if (!tp.field[i].valid) continue;
        k++;
        b = field(2'(tag), s, i, campaign_value(tp, i), at + k, k == n && commit_on_fields, abort_kind == 2 && k == abort_field);
        if (abort_kind == 2 && k == abort_field) break;
      end
    // some aimed at the start edge or the decision edge that a speculative start three edges after
    // the ARM gives
    abort_aim = $urandom_range(5);
    if (abort_kind == 3 && sb.spec_mode[s] && commit_on_fields && abort_aim < 2)
      b = ctrl(2'(tag), s, 1'b0, 1'b1, at + 3 + commit_deadline(sb.cfg[s], tp.length(), $urandom_range(1)));
    else if (abort_kind == 3 && sb.spec_mode[s] && abort_aim == 2) b = ctrl(2'(tag), s, 1'b0, 1'b1, at + 3);
    else if (abort_kind == 3) b = ctrl(2'(tag), s, 1'b0, 1'b1, at + k + $urandom_range(1, commit_deadline(sb.cfg[s], tp.length(), 1'b1) + 12));
    else if (abort_kind == 0 && n == 0) b = ctrl(2'(tag), s, 1'b1, 1'b0);
    wait_beat(first);
    @(negedge clk);
    if (sb.open_order[tag] != null && sb.open_order[tag].arm_edge == first.accepted_edge) begin
      longint ahead;
      ahead = older_orders_done(sb.open_order[tag]);
      alone_at_arm[sb.open_order[tag].order_id] = ahead >= 0 && ahead + 8 <= first.accepted_edge;
    end
    wait_beat(b);
    issued++;

    // host segments, template reloads and stream checks between orders
    if ($urandom_range(15) == 0) begin
      int host_session;
      host_session = $urandom_range(sessions - 1);
      host_segment_submit(host_session, host_payload($urandom_range(1, 1400), host_session), $urandom_range(1) ? 8'h08 : 8'h00);
      campaign_throttle_doorbell(host_session);
      hosts++;
    end
    if ($urandom_range(399) == 0) begin
      campaign_reload($urandom_range(sessions - 1), $urandom_range(TEMPLATES - 1));
      reloads++;
    end
    rtt_check_registers();
    if (sb.order_frames >= next_check) begin
      stream_checkpoint(32768);
      next_check += 2000;
    end
    if (sb.order_frames >= next_report) begin
      $display("campaign: %0d frames, %0d orders issued, %0d host segments, %0d bytes to the host, %0d errors", sb.order_frames,
               issued, hosts, rx_host_bytes, sb.errors);
      next_report += 10000;
    end
    if (sb.errors > 100) break;
  end

  // the peer's payload reaches the host, then everything settles with every window open
  campaign_source_stop = 1'b1;
  campaign_squeeze_stop = 1'b1;
  begin
    longint waited;
    bit left;
    waited = 0;
    do begin
      wait_edges(1000);
      waited += 1000;
      left = 1'b0;
      for (int i = 0; i < sessions; i++) if (peer.out_pending(i) || rx_expect[i].size() > 0) left = 1'b1;
    end while (left && waited < 2000000);
  end

  // The window update that ends a squeeze may have been lost on purpose, and the peer sends
  // nothing more on an idle session, so every session gets its final window once more, without
  // loss, before SND.WND is compared.
  peer.drop_out_percent = 0;
  for (s = 0; s < sessions; s++) if (peer.conn[s].state == PEER_ESTABLISHED) peer.send_ack(s, edge_count);
  wait_tx_consumed(400000);
  drain(2000, 400000);
  rx_host_stop = 1'b1;
  campaign_peer_stop = 1'b1;
  wait_edges(400);
  campaign_rx_poll(1'b0, 1'b1);
  rtt_check_registers();
  stream_checkpoint(0);
  host_final_check();
  foreach (sb.committed[s])
    if (sb.committed[s].size() != 0) tb_error($sformatf("session %0d: %0d committed bytes never reached the peer", s, sb.committed[s].size()));
  for (s = 0; s < sessions; s++)
    if (rx_expect[s].size() != 0 || rx_broken[s])
      tb_error($sformatf("session %0d: %0d bytes that the peer sent never reached host memory in order", s, rx_expect[s].size()));

  // send side against the model once everything is acknowledged
  for (s = 0; s < sessions; s++) begin
    bit [31:0] expected_window;
    axil.read_ok(session_reg(s, REG_S_SND_UNA), register_value);
    if (register_value != sb.snd_nxt[s]) tb_error($sformatf("session %0d: SND.UNA %08h, SND.NXT %08h", s, register_value, sb.snd_nxt[s]));
    expected_window = {16'd0, peer.conn[s].window} << peer.conn[s].wscale;
    axil.read_ok(session_reg(s, REG_S_SND_WND), register_value);
    if (register_value != expected_window) tb_error($sformatf("session %0d: SND.WND %0d, the peer shows %0d", s, register_value, expected_window));
    axil.read_ok(session_reg(s, CAMPAIGN_REG_CWND), register_value);
    if (longint'(register_value) < cw_lo[s] || longint'(register_value) > cw_hi[s])
      tb_error($sformatf("session %0d: cwnd %0d outside the model's %0d to %0d", s, register_value, cw_lo[s], cw_hi[s]));
  end
  axil.read_ok(CAMPAIGN_REG_FIFO_FULL, fifo_full);

  // The window and RTT models take a bare ACK that found room in the FIFO as taken by the engine
  axil.read_ok(CAMPAIGN_REG_SUM_FULL, summary_full);
  if (summary_full != 0) tb_error($sformatf("%0d segments dropped for a full summary queue", summary_full));
  if (fifo_full > fifo_maybe_drops)
    tb_error($sformatf("%0d segments dropped for a full RX FIFO, the model allows %0d", fifo_full, fifo_maybe_drops));

  // retransmit counters against the retransmissions tshark flags in the pcap
  engine_retransmits = 0;
  for (s = 0; s < sessions; s++) begin
    counter_read(s, 4, value);
    engine_retransmits += value;
  end
  fd = $fopen({out_dir, "/engine_retransmits"}, "w");
  $fdisplay(fd, "%0d", engine_retransmits);
  $fclose(fd);

  peer_resent = 0;
  peer_timeouts = 0;
  for (s = 0; s < sessions; s++) begin
    peer_resent += peer.conn[s].out_resent;
    peer_timeouts += peer.conn[s].out_timeouts;
  end
  $display("campaign: %0d order frames checked, %0d checksum, %0d length and %0d decimal errors", sb.order_frames,
           sb.checksum_errors, sb.length_errors, sb.decimal_errors);
  $display("campaign: %0d orders issued, %0d random aborts (%0d on the ARM, %0d on a field, %0d by CTRL)", issued,
           aborts_drawn[1] + aborts_drawn[2] + aborts_drawn[3], aborts_drawn[1], aborts_drawn[2], aborts_drawn[3]);
  $display("campaign: statuses sent %0d, aborted %0d, late %0d, range %0d, session reset %0d, REJ_TAG %0d, REJ_SESSION %0d, REJ_TEMPLATE %0d, REJ_BLOCKS %0d, REJ_WAITING %0d, REJ_THROTTLED %0d, PROTOCOL %0d",
           sb.outcome_count[MST_ST_SENT], sb.outcome_count[MST_ST_ABORTED], sb.outcome_count[MST_ST_LATE_MISS],
           sb.outcome_count[MST_ST_RANGE], sb.outcome_count[MST_ST_SESS_RESET], sb.outcome_count[MST_ST_REJ_TAG],
           sb.outcome_count[MST_ST_REJ_SESSION], sb.outcome_count[MST_ST_REJ_TEMPLATE], sb.outcome_count[MST_ST_REJ_BLOCKS],
           sb.outcome_count[MST_ST_REJ_WAITING], sb.outcome_count[MST_ST_REJ_THROTTLED], sb.outcome_count[MST_ST_PROTOCOL]);
  $display("campaign: %0d host segments, %0d template reloads, %0d retransmissions seen, %0d by the engine's counters",
           hosts, reloads, sb.retransmits, engine_retransmits);
  $display("campaign: %0d stream bytes compared with the peer, %0d stream errors", campaign_bytes_compared, stream_errors);
  $display("campaign: %0d bytes sent by the peer, %0d reached host memory in %0d receive entries, %0d ring wraps",
           peer_bytes_queued, rx_host_bytes, rx_host_entries, rx_wraps);
  $display("campaign: %0d host stalls, %0d with RX FIFO drops, ring found full %0d times", rx_stalls, rx_stalls_full,
           rx_ring_full_seen);
  $display("campaign: %0d segments dropped for a full RX FIFO (model allows %0d), %0d peer segments lost on purpose, %0d resent by the peer after %0d timeouts",
           fifo_full, fifo_maybe_drops, peer.dropped_out, peer_resent, peer_timeouts);
  $display("campaign: %0d window squeezes, %0d ARMs on a waiting session, %0d order starts checked against the usable window, %0d fall backs checked, %0d right edges checked, %0d edges held for blocks",
           squeezes, waiting_arms, window_starts_checked, fallbacks_checked, rx_edge_checks, throttled);
  $display("campaign: %0d RTT samples predicted, %0d confirmed by %0d SRTT and RTO reads, at most %0d hypotheses, %0d left out",
           rtt_samples, rtt_verified, rtt_reads, rtt_most_hypotheses, rtt_overflows);
  $display("campaign: %0d sessions stopped following the RTT after frames the engine may have lost, %0d seeded again from SRTT and RTO",
           rtt_suspensions, rtt_reseeds);
  if (rtt_samples == 0 || rtt_verified == 0) tb_error("no RTT sample was compared with the model");
  if (sb.outcome_count[MST_ST_REJ_WAITING] == 0 || waiting_arms == 0) tb_error("no ARM met an order waiting for its window");
  if (fallbacks_checked == 0) tb_error("no speculative order was seen to fall back");
  if (rx_stalls_full == 0) tb_error("no host stall filled the RX FIFO");
  if (rx_wraps == 0 || rx_host_bytes == 0) tb_error("the receive ring never wrapped");
  $display("campaign: aborts placed (landed) before the start %0d (%0d), on the start edge %0d (%0d), in the header %0d (%0d), in the payload %0d (%0d), on the decision edge %0d (%0d), %0d start words not seen in time, %0d turns without a session",
           placed_aborts[0], placed_landed[0], placed_aborts[1], placed_landed[1], placed_aborts[2], placed_landed[2],
           placed_aborts[3], placed_landed[3], placed_aborts[4], placed_landed[4], placed_unseen, placed_skipped);
  $display("campaign: aborts before the start %0d, on the start edge %0d, in the header %0d, in the payload %0d, on the decision edge %0d",
           sb.abort_phases[0], sb.abort_phases[1], sb.abort_phases[2], sb.abort_phases[3], sb.abort_phases[4]);
  foreach (sb.abort_phases[i]) if (sb.abort_phases[i] == 0) tb_error($sformatf("no abort fell in phase %0d of an order", i));
  thr_hosts_stop = 1'b1;
  campaign_throttle_check();
  check_counters(sessions, "end of campaign");
endtask

// DISPATCH
task automatic run_campaign(input string name, output bit found);
  found = 1'b1;
  case (name)
    "campaign": fork test_campaign(); join
    default:    found = 1'b0;
  endcase
endtask
