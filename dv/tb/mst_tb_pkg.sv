package mst_tb_pkg;

  import mst_types_pkg::*;
  import mst_model_pkg::*;
  import mst_bfm_pkg::*;
  import mst_strat_pkg::*;
  import mst_throttle_pkg::*;

  `include "mst_defs.vh"

  typedef struct {
    mst_order      order;
    strat_status_t status;
  } final_t;

  // FIELD and CTRL beats of an open order, judged against its final edge
  typedef struct {
    mst_order order;
    bit [1:0] tag;
    bit [5:0] session;
    longint   at_edge;
    bit       commit;
    bit       abort;
  } order_beat_t;

  typedef struct {
    bit [1:0] tag;
    bit [5:0] session;
    bit [3:0] code;
    bit [3:0] alt_code;    // also accepted where the tag may already be free
    bit       check_id;
    bit [15:0] order_id;
    longint   beat_edge;
  } expected_status_t;

  // Cover samples, one per judged order and one per placed field
  typedef struct {
    bit [3:0] code;
    bit       speculative;
    bit       started;
    bit       lane4;
    bit       vlan;
    bit       ts;
    bit       balance;
    bit       fix;
    int       abort_phase;   // -1 none, 0 before start, 1 start edge, 2 header, 3 payload, 4 decision edge
  } order_cover_t;

  typedef struct {
    bit [1:0] kind;
    int       width;
    int       slip;          // acceptance edge minus deadline edge, -1000 when no start edge is known
    bit       lane4;
  } field_cover_t;

  // Host segment as submitted on the transmit ring
  typedef struct {
    bytes_t   payload;
    bit [7:0] flags;
  } host_segment_t;

  // New data or a retransmission ended on the wire, for the RTT sample model
  typedef struct {
    int        session;
    bit        retransmit;
    bit [31:0] seq_end;
    longint    end_edge;
  } tx_event_t;

  // First transmission of a host segment, for a test that posts host frames to the throttle model
  typedef struct {
    int     session;
    longint start_edge;
  } host_start_t;

  // Latency figures of one run, reported against their targets
  typedef struct {
    longint arm_to_start_worst;
    longint commit_to_start_worst;
    int     arm_samples;
    int     commit_samples;
  } latency_t;

  class mst_scoreboard;
    mst_session_cfg   cfg[64];
    mst_template      tmpl[64][8];
    bit               tmpl_valid[64][8];
    bit               sendable[64];
    bit               spec_mode[64];
    bit               window_blocked[64];
    bit               spec_built = 1'b1;
    int               order_credit = -1;   // blocks left in the order reserve, -1 while a test does not follow it
    int               credit_taken[int];   // blocks booked by each open order, by order id

    bit [31:0]        snd_nxt[64];
    bit [31:0]        stream_base[64];
    bytes_t           committed[64];
    bit [31:0]        last_ack[64];
    bit [31:0]        last_tsval[64];
    bit               seen_frame[64];
    tcp_fields_t      last_header[64];
    int               lane_count[2];
    bit               ip_id_seen;
    bit [15:0]        last_ip_id;
    int               bad_since_ip_id;

    mst_order         open_order[4];
    mst_order         session_orders[64][$];
    final_t           finals[$];
    expected_status_t expected[$];
    bit [15:0]        next_order_id;
    bit [2:0]         arm_template[int];   // template of each ARM by order id, for the record of a rejection
    order_beat_t      order_beats[$];
    strat_status_t    unmatched[$];

    // counts
    int               errors;
    int               checksum_errors;
    int               length_errors;
    int               decimal_errors;
    int               frames_good;
    int               frames_bad;
    int               order_frames;
    int               host_frames;
    int               retransmits;
    int               control_frames;
    int               statuses;
    int               outcome_count[16];
    int               session_outcomes[64][16];
    latency_t         latency;
    order_cover_t     order_samples[$];
    field_cover_t     field_samples[$];
    host_segment_t    host_queue[64][$];   // submitted and not yet seen on the wire
    bit               keep_host_starts;
    host_start_t      host_starts[$];
    bit               host_check;          // new data that is not an order must be a queued host segment
    bit               keep_judged;
    bit               keep_tx_events;
    int               abort_phases[5];     // before start, start edge, header, payload, decision edge
    tx_event_t        tx_events[$];
    final_t           judged[$];
    mst_instr_model   instr = new();
    mst_wire_frame    order_wire[int];   // wire frame of an order, by order id, until it is judged

    // Throttle model, null while a test does not follow the throttle. With it every ARM that reaches
    // the token check is posted to it, an order stays open until its status shows whether it was
    // throttled, and every judged order posts its end.
    mst_throttle_model thr;
    mst_order         thr_open[int];     // accepted ARMs whose throttle outcome is not yet seen, by ARM serial
    int               thr_rejected[int]; // serial of each ARM expected REJ_BLOCKS that the throttle may reject first, by order id
    int               arm_serial;

    // A host abort of the session is in flight. An ARM of the session is taken as an open order until
    // its status shows whether its check came before the reset or after it.
    bit               reset_pending[64];

    function new();
      foreach (cfg[s]) begin
        cfg[s] = new();
        cfg[s].local_port = 16'(40000 + s);
        cfg[s].peer_port = 16'(9000 + s);
        for (int t = 0; t < 8; t++) begin
          tmpl[s][t] = new();
          tmpl_valid[s][t] = 1'b0;
        end
      end
      latency.arm_to_start_worst = -1;
      latency.commit_to_start_worst = -1;
    endfunction

    int               expect_errors;   // provoked by a self-test, counted but not reported as errors
    int               reset_replies;   // resets to segments without a connection
    bit               trace_frames;    // dump both frames at the first differing byte
    bit               keep_frames;     // every frame also goes to kept
    mst_wire_frame    kept[$];
    bit               accept_foreign;  // replies to segments of no session are not errors

    function void error(string what);
      errors++;
      if (expect_errors > 0) begin
        expect_errors--;
        $display("scoreboard: expected: %s", what);
      end else $error("scoreboard: %s", what);
    endfunction

    function void open_session(int s, bit [31:0] iss);
      snd_nxt[s] = iss + 1;
      stream_base[s] = iss + 1;
      committed[s] = {};
      sendable[s] = 1'b1;
    endfunction

    // STRATEGY BEATS

    function void expect_status(bit [1:0] tag, bit [5:0] session, bit [3:0] code, longint at_edge,
                                bit [3:0] alt_code = 4'hf, bit check_id = 1'b0, bit [15:0] order_id = 0);
      expected_status_t e;
      e.tag = tag;
      e.session = session;
      e.code = code;
      e.alt_code = (alt_code == 4'hf) ? code : alt_code;
      e.check_id = check_id;
      e.order_id = order_id;
      e.beat_edge = at_edge;
      expected.push_back(e);
    endfunction

    function void on_beat(mst_strat_beat b);
      mst_order o;
      order_beat_t ob;
      int s;
      bit [15:0] id;
      s = b.session;
      o = open_order[b.tag];

      // every ARM takes the next order id, accepted or rejected
      if (b.op == MST_OP_ARM) begin
        id = next_order_id++;
        b.order_id = id;
        b.arm_serial = arm_serial++;
        arm_template[id] = b.template_id;
        if (o != null)
          expect_status(b.tag, b.session, MST_ST_REJ_TAG, b.accepted_edge, sendable[s] ? MST_ST_REJ_TAG : MST_ST_REJ_SESSION,
                        1'b1, id);
        else if (!sendable[s]) expect_status(b.tag, b.session, MST_ST_REJ_SESSION, b.accepted_edge, 4'hf, 1'b1, id);
        else if (!tmpl_valid[s][b.template_id]) expect_status(b.tag, b.session, MST_ST_REJ_TEMPLATE, b.accepted_edge, 4'hf, 1'b1, id);
        else if (window_blocked[s] && waiting_order(s)) expect_status(b.tag, b.session, MST_ST_REJ_WAITING, b.accepted_edge, 4'hf, 1'b1, id);
        else if (order_credit >= 0 && order_blocks(tmpl[s][b.template_id].length()) > order_credit) begin
          if (thr != null) begin
            thr.arm(s, b.arm_serial, b.accepted_edge, 1'b0, id);
            thr_rejected[id] = b.arm_serial;
          end
          expect_status(b.tag, b.session, MST_ST_REJ_BLOCKS, b.accepted_edge, (thr != null) ? MST_ST_REJ_THROTTLED : 4'hf,
                        1'b1, id);
        end else begin
          if (order_credit >= 0) begin
            credit_taken[id] = order_blocks(tmpl[s][b.template_id].length());
            order_credit -= credit_taken[id];
          end
          o = new();
          o.tag = b.tag;
          o.session = s;
          o.tmpl = b.template_id;
          o.speculative = spec_mode[s] && spec_built;
          o.arm_edge = b.accepted_edge;
          o.order_id = id;
          o.arm_serial = b.arm_serial;
          if (b.commit) o.commit_edge = b.accepted_edge;
          if (b.abort) o.abort_edge = b.accepted_edge;
          open_order[b.tag] = o;
          session_orders[s].push_back(o);
          instr.arm(o);
          if (b.commit && !b.abort) instr.commit(o, b.accepted_edge);
          if (thr != null) begin
            thr.arm(s, b.arm_serial, b.accepted_edge, !b.abort && !(b.commit && tmpl[s][b.template_id].field_count() > 0), id);
            thr_open[b.arm_serial] = o;
          end
        end
        return;
      end

      if (o == null) begin
        expect_status(b.tag, b.session, MST_ST_PROTOCOL, b.accepted_edge);
        return;
      end

      // beats that the order refuses, leaving it untouched
      if (b.op == MST_OP_FIELD && (!tmpl[o.session][o.tmpl].field[b.field].valid || o.present[b.field] ||
                                   (o.commit_edge >= 0 && o.commit_edge < b.accepted_edge))) begin
        expect_status(b.tag, 6'(o.session), MST_ST_PROTOCOL, b.accepted_edge);
        return;
      end
      if (b.op == MST_OP_CTRL && b.commit && !b.abort && o.commit_edge >= 0) begin
        expect_status(b.tag, 6'(o.session), MST_ST_PROTOCOL, b.accepted_edge);
        return;
      end

      if (b.op == MST_OP_FIELD) begin
        o.present[b.field] = 1'b1;
        o.value[b.field] = b.value;
        o.field_edge[b.field] = b.accepted_edge;
        o.range_bad[b.field] = !tmpl[o.session][o.tmpl].in_range(b.field, b.value);
      end
      if (b.commit && o.commit_edge < 0) o.commit_edge = b.accepted_edge;
      if (b.abort && o.abort_edge < 0) o.abort_edge = b.accepted_edge;
      ob.order = o;
      ob.tag = b.tag;
      ob.session = 6'(o.session);
      ob.at_edge = b.accepted_edge;
      ob.commit = b.commit;
      ob.abort = b.abort;
      order_beats.push_back(ob);
    endfunction

    // A beat that lands after its order ended, or on its last edge without causing the end,
    // finds no open order.
    function void judge_beats(mst_order o, longint final_edge, bit [3:0] code);
      for (int i = 0; i < order_beats.size(); i++) begin
        order_beat_t ob;
        bit caused;
        ob = order_beats[i];
        if (ob.order != o) continue;
        caused = ob.abort || (ob.commit && code == MST_ST_LATE_MISS && o.commit_edge == final_edge && commit_short(o));
        if (final_edge >= 0 && (ob.at_edge > final_edge || (ob.at_edge == final_edge && !caused && code != MST_ST_SENT)))
          expect_status(ob.tag, ob.session, MST_ST_PROTOCOL, ob.at_edge);
        else if (ob.commit && !ob.abort) instr.commit(o, ob.at_edge);
        order_beats.delete(i);
        i--;
      end
    endfunction

    // The commit found a late field missing, so the commit itself ended the order. A field on the
    // commit's own beat is not missing.
    function bit commit_short(mst_order o);
      mst_template t;
      t = tmpl[o.session][o.tmpl];
      foreach (t.field[i])
        if (t.field[i].valid && (!o.present[i] || o.field_edge[i] > o.commit_edge)) return 1'b1;
      return 1'b0;
    endfunction

    // Every open order of the session ends with a session-reset status
    function void session_reset(int s, longint at_edge);
      for (int i = 0; i < session_orders[s].size(); i++)
        if (session_orders[s][i].reset_edge < 0) session_orders[s][i].reset_edge = at_edge;
      sendable[s] = 1'b0;
    endfunction

    // One block of the retransmit buffer per started 128 payload bytes
    function int order_blocks(int length);
      return (length + 127) / 128;
    endfunction

    function bit waiting_order(int s);
      for (int i = 0; i < session_orders[s].size(); i++) if (session_orders[s][i].start_edge < 0) return 1'b1;
      return 1'b0;
    endfunction

    // WIRE FRAMES

    function int session_of(input parsed_t p);
      foreach (cfg[s])
        if (p.src_port == cfg[s].local_port && p.dst_port == cfg[s].peer_port && p.dst_ip == cfg[s].peer_ip)
          return s;
      return -1;
    endfunction

    // Classifies the first differing byte for the campaign's error counts
    function void count_difference(mst_session_cfg c, int at, int tmpl_offset_base);
      int ip;
      ip = eth_header_len(c);
      if (at == ip + 10 || at == ip + 11 || at == tcp_checksum_position(c) || at == tcp_checksum_position(c) + 1)
        checksum_errors++;
      else if (at == ip + 2 || at == ip + 3) length_errors++;
      else if (at >= tmpl_offset_base) decimal_errors++;
    endfunction

    function void compare(input bytes_t expected_bytes, input bytes_t actual, input int s, input string what);
      int n;
      n = (expected_bytes.size() < actual.size()) ? expected_bytes.size() : actual.size();
      for (int i = 0; i < n; i++)
        if (expected_bytes[i] != actual[i]) begin
          error($sformatf("session %0d %s: byte %0d is %02h, model %02h", s, what, i, actual[i], expected_bytes[i]));
          count_difference(cfg[s], i, payload_position(cfg[s]));
          if (trace_frames) begin
            string line;
            line = "";
            for (int k = 0; k < n; k++) line = {line, $sformatf("%02h", actual[k]), (actual[k] != expected_bytes[k]) ? "*" : " "};
            $display("  wire : %s", line);
            line = "";
            for (int k = 0; k < n; k++) line = {line, $sformatf("%02h ", expected_bytes[k])};
            $display("  model: %s", line);
          end
          return;
        end
      if (expected_bytes.size() != actual.size()) begin
        length_errors++;
        error($sformatf("session %0d %s: %0d bytes, model %0d", s, what, actual.size(), expected_bytes.size()));
      end
    endfunction

    function void on_frame(mst_wire_frame w);
      bytes_t body, expected_wire, expected_body, payload;
      parsed_t p;
      int s;
      mst_order o;
      bit good;
      bit [31:0] offset;

      if (keep_frames) kept.push_back(w);
      good = w.status == FRAME_GOOD;
      if (good) frames_good++;
      else frames_bad++;
      body = good ? w.without_fcs() : w.data;
      p = parse_frame(body);

      // one identification per IPv4 frame, aborted frames possibly included
      if (!good) bad_since_ip_id++;
      else if (p.ok) begin
        bit [15:0] step;
        step = p.h.ip_id - last_ip_id;
        if (ip_id_seen && (step == 0 || step > 16'(1 + bad_since_ip_id)))
          error($sformatf("IP identification went from %04h to %04h", last_ip_id, p.h.ip_id));
        last_ip_id = p.h.ip_id;
        ip_id_seen = 1'b1;
        bad_since_ip_id = 0;
      end
      if (!p.ok) begin
        if (good && !({body[12], body[13]} == MST_ETYPE_ARP)) error("good frame that is neither TCP nor ARP");
        if (!good) start_unknown_order(w);
        return;
      end
      s = session_of(p);
      // A reset reply to a segment without a connection goes to any address, with no payload.
      if (s < 0 && good && p.h.flags[MST_TCP_RST] && p.payload_len == 0) begin
        reset_replies++;
        if (!p.ip_sum_ok || !p.tcp_sum_ok) begin
          checksum_errors++;
          error($sformatf("reset reply to port %0d: checksum wrong", p.dst_port));
        end
        return;
      end
      if (s < 0) begin
        if (!accept_foreign) error($sformatf("frame from port %0d to %0d matches no session", p.src_port, p.dst_port));
        return;
      end

      if (good) begin
        if (!p.ip_sum_ok) begin
          checksum_errors++;
          error($sformatf("session %0d: IPv4 checksum wrong", s));
        end
        if (!p.tcp_sum_ok) begin
          checksum_errors++;
          error($sformatf("session %0d: TCP checksum wrong", s));
        end
        if (p.h.flags[MST_TCP_ACK]) begin
          if (seen_frame[s] && seq_lt(p.h.ack, last_ack[s]))
            error($sformatf("session %0d: ACK went back from %08h to %08h", s, last_ack[s], p.h.ack));
          last_ack[s] = p.h.ack;
        end
        if (p.ts_present) begin
          if (seen_frame[s] && seq_lt(p.h.tsval, last_tsval[s]))
            error($sformatf("session %0d: TSval went back", s));
          last_tsval[s] = p.h.tsval;
        end
        seen_frame[s] = 1'b1;
        last_header[s] = p.h;
      end

      for (int i = 0; i < p.payload_len && p.payload_start + i < body.size(); i++) payload.push_back(body[p.payload_start+i]);

      // order frames: the oldest order of the session that has not yet reached the wire
      o = null;
      for (int i = 0; i < session_orders[s].size(); i++)
        if (session_orders[s][i].start_edge < 0 && !ended_unsent(session_orders[s][i], w.start_edge) &&
            (session_orders[s][i].abort_edge < 0 || session_orders[s][i].abort_edge >= w.start_edge - 3)) begin
          o = session_orders[s][i];
          break;
        end
      if (o != null && p.payload_len == tmpl[s][o.tmpl].length() && p.h.seq == snd_nxt[s] && !p.h.flags[MST_TCP_SYN] &&
          !(good && host_head_matches(s, payload))) begin
        bit [3:0] code;
        longint decided;
        o.start_edge = w.start_edge;
        o.end_edge = w.end_edge;
        o.lane4 = w.lane4;
        o.seq = snd_nxt[s];
        order_wire[o.order_id] = w;
        lane_count[o.lane4]++;
        code = order_outcome(cfg[s], tmpl[s][o.tmpl], o, decided);
        order_frames++;
        record_latency(o);
        if (good) begin
          if (code != MST_ST_SENT)
            error($sformatf("session %0d tag %0d: frame ended good, model outcome %0d", s, o.tag, code));
          expected_body = order_frame(cfg[s], tmpl[s][o.tmpl], o, p.h);
          expected_wire = wire_frame(expected_body);
          begin
            int errors_at_start;
            errors_at_start = errors;
            compare(expected_wire, w.data, s, "order frame");
            if (trace_frames && errors != errors_at_start)
              foreach (tmpl[s][o.tmpl].field[i])
                if (tmpl[s][o.tmpl].field[i].valid)
                  $display("  field %0d: kind %0d offset %0d width %0d scale %0d value %0d, payload at %0d, lane4 %0b", i,
                           tmpl[s][o.tmpl].field[i].kind, tmpl[s][o.tmpl].field[i].offset, tmpl[s][o.tmpl].field[i].width,
                           tmpl[s][o.tmpl].field[i].scale, $signed(o.value[i]), payload_position(cfg[s]), o.lane4);
          end
          foreach (payload[i]) committed[s].push_back(payload[i]);
          snd_nxt[s] += p.payload_len;
          if (keep_tx_events) tx_events.push_back('{s, 1'b0, snd_nxt[s], w.end_edge});
        end else if (code == MST_ST_SENT)
          error($sformatf("session %0d tag %0d: frame ended with an error, model expects it sent", s, o.tag));
        return;
      end
      if (!good) return;

      if (p.payload_len > 0) begin
        if (p.h.seq == snd_nxt[s]) begin
          host_frames++;
          check_host_segment(s, payload, p.h.flags);
          if (keep_host_starts) host_starts.push_back('{s, w.start_edge});
          foreach (payload[i]) committed[s].push_back(payload[i]);
          snd_nxt[s] += p.payload_len;
          if (keep_tx_events) tx_events.push_back('{s, 1'b0, snd_nxt[s], w.end_edge});
        end else if (seq_lt(p.h.seq, snd_nxt[s]) && seq_ge(p.h.seq, stream_base[s])) begin
          retransmits++;
          if (keep_tx_events) tx_events.push_back('{s, 1'b1, p.h.seq + p.payload_len, w.end_edge});
          instr.retransmit(s, w.start_edge, w.end_edge);
          offset = p.h.seq - stream_base[s];
          foreach (payload[i])
            if (offset + i < committed[s].size() && committed[s][offset+i] != payload[i]) begin
              error($sformatf("session %0d: retransmitted byte at SEQ %08h differs", s, p.h.seq + i));
              break;
            end
        end else error($sformatf("session %0d: data at SEQ %08h, SND.NXT is %08h", s, p.h.seq, snd_nxt[s]));
      end else control_frames++;
    endfunction

    // HOST SEGMENTS

    function bit host_head_matches(int s, bytes_t payload);
      return host_queue[s].size() > 0 && host_queue[s][0].payload == payload;
    endfunction

    function void check_host_segment(int s, bytes_t payload, bit [7:0] flags);
      host_segment_t h;
      if (host_queue[s].size() == 0) begin
        if (host_check) error($sformatf("session %0d: %0d bytes of new data that no order or host segment owns", s, payload.size()));
        return;
      end
      h = host_queue[s].pop_front();
      if (h.payload != payload) error($sformatf("session %0d: host segment of %0d bytes sent as %0d differing bytes", s,
                                                h.payload.size(), payload.size()));
      if (flags != (h.flags | 8'h10)) error($sformatf("session %0d: host segment flags %02h, descriptor gave %02h", s, flags, h.flags));
    endfunction

    // An order whose final status left before its frame could have started was never sent
    function bit ended_unsent(mst_order o, longint start_edge);
      foreach (finals[i])
        if (finals[i].order == o && finals[i].status.at_edge < start_edge) return 1'b1;
      return 1'b0;
    endfunction

    // A frame aborted before its header was out belongs to the oldest order still waiting to start
    // that can be aborted on it. A conservative order starts only after its commit.
    function void start_unknown_order(mst_wire_frame w);
      mst_order best;
      best = null;
      foreach (session_orders[s])
        for (int i = 0; i < session_orders[s].size(); i++)
          if (session_orders[s][i].start_edge < 0 && session_orders[s][i].arm_edge < w.start_edge &&
              !ended_unsent(session_orders[s][i], w.start_edge) && !cannot_abort(session_orders[s][i], w.start_edge) &&
              (session_orders[s][i].speculative || (session_orders[s][i].commit_edge >= 0 &&
                                                    session_orders[s][i].commit_edge < w.start_edge)) &&
              (best == null || session_orders[s][i].arm_edge < best.arm_edge))
            best = session_orders[s][i];
      if (best == null) return;
      best.start_edge = w.start_edge;
      best.end_edge = w.end_edge;
      best.lane4 = w.lane4;
      order_wire[best.order_id] = w;
    endfunction

    // Every field and the commit in before the earliest deadline of a frame starting on this edge,
    // and no abort: such an order, waiting for its window say, ends good once it starts
    function bit cannot_abort(mst_order o, longint start_edge);
      mst_template t;
      if (o.abort_edge >= 0 || o.reset_edge >= 0 || o.commit_edge < 0 || o.commit_edge >= start_edge - 2) return 1'b0;
      t = tmpl[o.session][o.tmpl];
      foreach (t.field[i])
        if (t.field[i].valid && (!o.present[i] || o.range_bad[i] || o.field_edge[i] >= start_edge - 2)) return 1'b0;
      return 1'b1;
    endfunction

    function void record_latency(mst_order o);
      longint d;
      if (o.speculative) begin
        d = o.start_edge - o.arm_edge;
        latency.arm_samples++;
        if (d > latency.arm_to_start_worst) latency.arm_to_start_worst = d;
      end else if (o.commit_edge >= 0) begin
        d = o.start_edge - o.commit_edge;
        latency.commit_samples++;
        if (d > latency.commit_to_start_worst) latency.commit_to_start_worst = d;
      end
    endfunction

    // STATUS BEATS

    function void on_status(strat_status_t st);
      mst_order o;
      final_t f;
      statuses++;
      outcome_count[st.code]++;
      session_outcomes[st.session][st.code]++;
      if (st.code == MST_ST_REJ_THROTTLED && thr != null && open_order[st.tag] != null &&
          open_order[st.tag].order_id == st.order_id && thr_open.exists(open_order[st.tag].arm_serial)) begin
        throttled_order(open_order[st.tag], st);
        return;
      end
      if (st.code == MST_ST_REJ_SESSION && open_order[st.tag] != null && open_order[st.tag].order_id == st.order_id &&
          reset_pending[open_order[st.tag].session]) begin
        refused_order(open_order[st.tag], st);
        return;
      end
      if (st.code >= MST_ST_REJ_TAG) begin
        if (!match_expected(st)) unmatched.push_back(st);
        return;
      end
      o = open_order[st.tag];
      if (o == null) begin
        error($sformatf("final status code %0d on tag %0d with no open order", st.code, st.tag));
        return;
      end
      if (st.session != o.session) error($sformatf("status tag %0d: session %0d, expected %0d", st.tag, st.session, o.session));
      if (st.order_id != o.order_id) error($sformatf("status tag %0d: order id %0d, expected %0d", st.tag, st.order_id, o.order_id));
      open_order[st.tag] = null;
      f.order = o;
      f.status = st;
      finals.push_back(f);
      if (thr_open.exists(o.arm_serial)) begin
        thr.observe(o.arm_serial, 1'b0);
        thr_open.delete(o.arm_serial);
      end
    endfunction

    // An ARM taken as an open order that the throttle rejected
    function void throttled_order(mst_order o, strat_status_t st);
      thr_open.delete(o.arm_serial);
      thr.observe(o.arm_serial, 1'b1);
      refused_order(o, st);
    endfunction

    // An ARM taken as an open order that its check refused: the order never was, its beats found no
    // open order, and the rejection is recorded instead
    function void refused_order(mst_order o, strat_status_t st);
      open_order[o.tag] = null;
      for (int k = 0; k < session_orders[o.session].size(); k++)
        if (session_orders[o.session][k] == o) begin
          session_orders[o.session].delete(k);
          break;
        end
      if (credit_taken.exists(o.order_id)) begin
        if (order_credit >= 0) order_credit += credit_taken[o.order_id];
        credit_taken.delete(o.order_id);
      end
      for (int i = 0; i < order_beats.size(); i++)
        if (order_beats[i].order == o) begin
          expect_status(order_beats[i].tag, order_beats[i].session, MST_ST_PROTOCOL, order_beats[i].at_edge);
          order_beats.delete(i);
          i--;
        end
      instr.unarm(o);
      instr.reject(st.tag, st.session, o.order_id, st.code, o.arm_edge);
      instr.reject_record(st.session, o.tmpl, o.order_id, st.code, o.arm_edge);
      if (st.session != o.session)
        error($sformatf("status tag %0d code %0d: session %0d, expected %0d", st.tag, st.code, st.session, o.session));
    endfunction

    function bit match_expected(strat_status_t st);
      foreach (expected[i])
        if (expected[i].tag == st.tag && (expected[i].code == st.code || expected[i].alt_code == st.code)) begin
          if (expected[i].session != st.session && st.code != MST_ST_PROTOCOL)
            error($sformatf("status tag %0d code %0d: session %0d, expected %0d", st.tag, st.code, st.session,
                            expected[i].session));
          if (expected[i].check_id && expected[i].order_id != st.order_id)
            error($sformatf("status tag %0d code %0d: order id %0d, expected %0d", st.tag, st.code, st.order_id,
                            expected[i].order_id));
          if (st.code != MST_ST_PROTOCOL)
            instr.reject(st.tag, st.session, expected[i].check_id ? expected[i].order_id : st.order_id, st.code,
                         expected[i].beat_edge);
          if (st.code != MST_ST_PROTOCOL && expected[i].check_id)
            instr.reject_record(st.session, arm_template[expected[i].order_id], expected[i].order_id, st.code,
                                expected[i].beat_edge);
          if (expected[i].check_id && thr_rejected.exists(expected[i].order_id)) begin
            thr.observe(thr_rejected[expected[i].order_id], st.code == MST_ST_REJ_THROTTLED);
            thr_rejected.delete(expected[i].order_id);
          end
          expected.delete(i);
          return 1'b1;
        end
      return 1'b0;
    endfunction

    // Final statuses are judged once the order's frame has ended or can no longer start
    function void tick(longint now);
      bit [3:0] code;
      longint decided;
      for (int i = 0; i < finals.size(); i++) begin
        mst_order o;
        o = finals[i].order;
        if (o.start_edge < 0 && now < finals[i].status.at_edge + 64) continue;
        if (o.start_edge >= 0 && now < finals[i].status.at_edge + 8) continue;
        code = order_outcome(cfg[o.session], tmpl[o.session][o.tmpl], o, decided);
        if (o.start_edge < 0 && (code == MST_ST_SENT || code != finals[i].status.code) &&
            ended_before_start(cfg[o.session], tmpl[o.session][o.tmpl], o, finals[i].status.at_edge,
                               finals[i].status.code))
          code = order_outcome(cfg[o.session], tmpl[o.session][o.tmpl], o, decided);
        judge_beats(o, decided, code);
        cover_order(o, finals[i].status.code);
        if (keep_judged) judged.push_back(finals[i]);
        if (o.start_edge < 0 && code == MST_ST_SENT)
          error($sformatf("tag %0d session %0d: status %0d for an order that never reached the wire", o.tag,
                          o.session, finals[i].status.code));
        else if (code != finals[i].status.code)
          error($sformatf("tag %0d session %0d: status %0d, model %0d", o.tag, o.session, finals[i].status.code, code));
        if (order_wire.exists(o.order_id)) begin
          o.end_edge = order_wire[o.order_id].end_edge;
          order_wire.delete(o.order_id);
        end
        instr.finish(o, tmpl[o.session][o.tmpl], code, decided);

        // A session reset, or a miss before a start that the wire did not show, ends no later than
        // the edge before the status beat, and one edge after its decision if the start word left.
        if (thr != null) begin
          bit started;
          longint last;
          started = o.start_edge >= 0;
          last = finals[i].status.at_edge - (started ? 2 : 1);
          if (code == MST_ST_SESS_RESET || (!started && code == MST_ST_LATE_MISS))
            thr.end_order(o.arm_serial, thr_cause(o, code, decided), started, (decided < last) ? decided : last, last);
          else thr.end_order(o.arm_serial, thr_cause(o, code, decided), started, decided);
        end

        // an order that never became a descriptor gives its blocks back
        if (credit_taken.exists(o.order_id)) begin
          if (code != MST_ST_SENT && order_credit >= 0) order_credit += credit_taken[o.order_id];
          credit_taken.delete(o.order_id);
        end
        for (int k = 0; k < session_orders[o.session].size(); k++)
            if (session_orders[o.session][k] == o) begin
              session_orders[o.session].delete(k);
              break;
            end
        finals.delete(i);
        i--;
      end
      for (int i = 0; i < unmatched.size(); i++)
        if (match_expected(unmatched[i])) begin
          unmatched.delete(i);
          i--;
        end else if (now > unmatched[i].at_edge + 256) begin
          error($sformatf("unexpected status tag %0d session %0d code %0d at edge %0d", unmatched[i].tag,
                          unmatched[i].session, unmatched[i].code, unmatched[i].at_edge));
          unmatched.delete(i);
          i--;
        end
      foreach (expected[i])
        if (now > expected[i].beat_edge + 512) begin
          error($sformatf("no status code %0d for tag %0d", expected[i].code, expected[i].tag));
          expected.delete(i);
          break;
        end
    endfunction

    // A LATE_MISS is a short commit when the order's own commit beat ended it, and a deadline miss
    // when the patch point found a field or the commit missing after its deadline
    function thr_end_cause_t thr_cause(mst_order o, bit [3:0] code, longint decided);
      bit short_commit, missed;
      case (code)
        MST_ST_SENT: return THR_CAUSE_SENT;
        MST_ST_ABORTED: return THR_CAUSE_ABORT;
        MST_ST_RANGE: return THR_CAUSE_RANGE;
        MST_ST_SESS_RESET: return THR_CAUSE_RESET;
        default: ;
      endcase
      short_commit = o.commit_edge >= 0 && o.commit_edge == decided && commit_short(o);
      missed = deadline_missed(o, decided);
      if (short_commit && missed) return THR_CAUSE_EITHER;
      if (short_commit) return THR_CAUSE_COMMIT_SHORT;
      if (!missed) error($sformatf("tag %0d session %0d: LATE_MISS decided on edge %0d by neither the commit nor a deadline", o.tag,
                                   o.session, decided));
      return THR_CAUSE_DEADLINE;
    endfunction

    // A field or commit deadline of the order's start, or its planned start, takes effect on the edge
    function bit deadline_missed(mst_order o, longint at_edge);
      mst_template t;
      longint start, deadline;
      bit lane4;
      t = tmpl[o.session][o.tmpl];
      start = (o.start_edge >= 0) ? o.start_edge : o.planned_start;
      lane4 = (o.start_edge >= 0) ? o.lane4 : o.planned_lane4;
      if (start < 0) return 1'b0;
      foreach (t.field[i]) begin
        if (!t.field[i].valid) continue;
        deadline = start + field_deadline(cfg[o.session], t, i, lane4);
        if ((!o.present[i] || o.field_edge[i] > deadline) && deadline + 1 == at_edge) return 1'b1;
      end
      deadline = start + commit_deadline(cfg[o.session], t.length(), lane4);
      return (o.commit_edge < 0 || o.commit_edge > deadline) && deadline + 1 == at_edge;
    endfunction

    // Phase of the frame in which a strategy abort was accepted: 0 before the start, 1 on the start
    // edge, 2 in the header, 3 in the payload, 4 on the decision edge, -1 for none or a later one
    function int abort_phase(mst_order o);
      mst_template t;
      mst_session_cfg k;
      longint payload_edge, decide;
      if (o.abort_edge < 0) return -1;
      if (o.start_edge < 0 || o.abort_edge < o.start_edge) return 0;
      t = tmpl[o.session][o.tmpl];
      k = cfg[o.session];
      payload_edge = o.start_edge + byte_leave_offset(payload_position(k), o.lane4);
      decide = o.start_edge + commit_deadline(k, t.length(), o.lane4);
      if (o.abort_edge == o.start_edge) return 1;
      if (o.abort_edge < payload_edge) return 2;
      if (o.abort_edge < decide) return 3;
      if (o.abort_edge == decide) return 4;
      return -1;
    endfunction

    function void cover_order(mst_order o, bit [3:0] code);
      order_cover_t c;
      mst_template t;
      mst_session_cfg k;
      t = tmpl[o.session][o.tmpl];
      k = cfg[o.session];
      c.code = code;
      c.speculative = o.speculative;
      c.started = o.start_edge >= 0;
      c.lane4 = o.lane4;
      c.vlan = k.vlan_en;
      c.ts = k.ts_on;
      c.balance = t.balance_en;
      c.fix = t.fix_en;
      c.abort_phase = abort_phase(o);
      if (c.abort_phase >= 0) abort_phases[c.abort_phase]++;
      order_samples.push_back(c);
      foreach (t.field[i]) begin
        field_cover_t f;
        if (!t.field[i].valid || !o.present[i]) continue;
        f.kind = t.field[i].kind;
        f.width = t.field[i].width;
        f.lane4 = c.started ? o.lane4 : o.planned_lane4;
        if (c.started) f.slip = int'(o.field_edge[i] - o.start_edge) - field_deadline(k, t, i, o.lane4);
        else if (o.planned_start >= 0)
          f.slip = int'(o.field_edge[i] - o.planned_start) - field_deadline(k, t, i, o.planned_lane4);
        else f.slip = -1000;
        field_samples.push_back(f);
      end
    endfunction

    // END OF TEST

    function void final_check(mst_peer peer, bit check_streams);
      foreach (open_order[t])
        if (open_order[t] != null) error($sformatf("tag %0d: order armed at edge %0d has no final status", t, open_order[t].arm_edge));
      foreach (finals[i]) error($sformatf("tag %0d: status not judged", finals[i].order.tag));
      foreach (expected[i]) error($sformatf("tag %0d: status code %0d never came", expected[i].tag, expected[i].code));
      if (!check_streams) return;
      foreach (committed[s]) begin
        bytes_t got;
        if (committed[s].size() == 0) continue;
        got = peer.received_stream(s);
        if (got.size() != committed[s].size())
          error($sformatf("session %0d: peer holds %0d bytes, %0d were committed", s, got.size(), committed[s].size()));
        else
          foreach (got[i])
            if (got[i] != committed[s][i]) begin
              error($sformatf("session %0d: peer stream differs at byte %0d", s, i));
              break;
            end
      end
    endfunction

    function void report();
      $display("scoreboard: %0d good and %0d bad frames, %0d order, %0d host, %0d retransmitted, %0d control",
               frames_good, frames_bad, order_frames, host_frames, retransmits, control_frames);
      $display("scoreboard: %0d status beats, %0d errors (%0d checksum, %0d length, %0d decimal)", statuses, errors,
               checksum_errors, length_errors, decimal_errors);
    endfunction
  endclass

endpackage
