package mst_bfm_pkg;

  import mst_types_pkg::bytes_t;

  // WIRE FRAMES

  typedef enum int {
    FRAME_GOOD,
    FRAME_BAD_FCS,
    FRAME_ERROR_END,     // /E/ inside the frame or in place of /T/
    FRAME_UNTERMINATED,  // control character other than /T/ or /E/ inside the frame
    FRAME_BAD_PREAMBLE
  } frame_status_t;

  class mst_wire_frame;
    bytes_t        data;        // destination MAC to the FCS, FCS included when complete
    longint        start_edge;  // edge on which the start word left
    longint        end_edge;    // edge on which the terminate word left
    bit            lane4;
    int            idle_before; // idle bytes since the previous terminate
    frame_status_t status;

    function bytes_t without_fcs();
      bytes_t b;
      b = data;
      repeat (4) if (b.size() > 0) void'(b.pop_back());
      return b;
    endfunction
  endclass

  // CRC-32 of the link, bit-serial, written apart from the reference model
  function automatic bit [31:0] link_crc(input bytes_t data, input int len);
    bit [31:0] r;
    r = '1;
    for (int i = 0; i < len; i++)
      for (int b = 0; b < 8; b++)
        if (r[0] ^ data[i][b]) r = (r >> 1) ^ 32'hedb88320;
        else r = r >> 1;
    return r ^ 32'hffffffff;
  endfunction

  // PCAP WRITER

  // Each record's timestamp carries the edge number in microseconds, so a reader's time
  // column is the cycle count.
  class mst_pcap;
    int fd;
    int count;

    function new(string path);
      fd = $fopen(path, "wb");
      count = 0;
      if (fd == 0) $error("cannot open %s", path);
      else begin
        put32(32'ha1b2c3d4);
        put16(16'd2);
        put16(16'd4);
        put32(32'd0);
        put32(32'd0);
        put32(32'd65535);
        put32(32'd1);
      end
    endfunction

    function void put8(bit [7:0] v);
      $fwrite(fd, "%c", v);
    endfunction

    function void put16(bit [15:0] v);
      put8(v[7:0]);
      put8(v[15:8]);
    endfunction

    function void put32(bit [31:0] v);
      put16(v[15:0]);
      put16(v[31:16]);
    endfunction

    function void write(input bytes_t frame, input longint edge_count);
      if (fd == 0) return;
      put32(32'(edge_count / 1000000));
      put32(32'(edge_count % 1000000));
      put32(32'(frame.size()));
      put32(32'(frame.size()));
      foreach (frame[i]) put8(frame[i]);
      count++;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // EXCHANGE-SIDE TCP PEER

  typedef enum int {PEER_CLOSED, PEER_LISTEN, PEER_SYN_SENT, PEER_SYN_RCVD, PEER_ESTABLISHED,
                    PEER_CLOSE_WAIT, PEER_LAST_ACK, PEER_FIN_WAIT, PEER_TIME_WAIT} peer_state_t;

  class mst_peer_conn;
    // addressing, as seen from the peer
    bit [47:0]   mac       = 48'h02_00_00_00_00_02;
    bit [47:0]   dut_mac   = 48'h02_00_00_00_00_01;
    bit          vlan_en   = 1'b0;
    bit [15:0]   vlan_tci  = 16'h0064;
    bit [31:0]   ip        = 32'h0a_00_00_02;
    bit [31:0]   dut_ip    = 32'h0a_00_00_01;
    bit [15:0]   port      = 16'd9000;
    bit [15:0]   dut_port  = 16'd40000;

    // options offered by the peer
    bit [15:0]   mss       = 16'd1460;
    bit [3:0]    wscale    = 4'd7;
    bit          ts_offer  = 1'b1;

    // state
    peer_state_t state     = PEER_LISTEN;
    bit          scripted;  // record only, the test sends every reply
    bit          ts_on;
    bit [3:0]    dut_wscale;
    bit [31:0]   ts_recent;
    bit [31:0]   irs;       // engine's ISS
    bit [31:0]   rcv_nxt;   // next byte expected from the engine
    bit [31:0]   iss       = 32'h1000_0000;
    bit [31:0]   snd_nxt;
    bit [31:0]   snd_una;
    bit [15:0]   window    = 16'hffff;   // field value advertised
    bit [31:0]   dut_window;             // engine's last advertised window, scaled
    bit [15:0]   ip_id;

    // stream from the engine, by offset from IRS + 1
    bit [7:0]    stream[int unsigned];
    bit          held[int unsigned];     // offsets received above RCV.NXT
    int unsigned stream_len;
    int          segments;
    int          retransmissions;
    int          retransmit_mismatches;
    int          probes;
    longint      probe_edges[$];         // edge on which each window probe arrived
    int          fins;
    int          rsts;
    bytes_t      frames_in[$];

    // payload toward the engine, sent by pump() within the window the engine shows
    bit          out_on;
    bytes_t      out_data;               // from out_base, unacknowledged or not yet sent
    bit [31:0]   out_base;
    bit [31:0]   resend_nxt;             // go-back-N point, at most snd_nxt
    bit [31:0]   send_edge;              // right edge shown by the engine, ACK plus scaled window
    bit          send_edge_valid;
    bit [15:0]   dut_mss       = 16'd536;
    longint      rto_due;
    int          rto_backoff;
    int          dup_acks;
    int          out_segments;
    int          out_resent;
    int          out_timeouts;
    longint      out_bytes;
  endclass

  typedef struct {
    longint release_edge;
    int     session;
    bytes_t frame;
  } peer_out_t;

  class mst_peer;
    mst_peer_conn conn[64];
    peer_out_t    out_queue[$];
    bytes_t       none;

    // impairments on segments from the engine
    int           drop_in_count;      // drop this many next data segments
    bit [31:0]    drop_in_seq[$];     // drop the first data segment that carries this SEQ
    int           drop_in_percent;
    int           delay_in_edges;     // applied by deliver()
    int           delay_in_jitter;
    int           duplicate_in_percent;
    int           reorder_in_percent;
    peer_out_t    in_queue[$];

    // impairments on segments to the engine
    int           delay_edges    = 20;
    int           delay_jitter   = 0;
    int           drop_out_count;     // drop this many next segments
    int           drop_out_percent;
    bit           drop_window_updates;
    int           duplicate_percent;
    int           reorder_percent;
    bit           ack_every_segment = 1'b1;
    bit           auto_close = 1'b1;  // answer a FIN with its own FIN
    bit           keep_stream = 1'b1; // store received bytes to compare retransmissions

    // sender toward the engine
    int           out_rto_edges  = 3000;
    int           out_rto_limit  = 48000;
    int           out_segment_max = 1460;

    // peer clock for TSval
    bit [31:0]    ts_clock = 32'd100;

    int           checksum_errors;
    int           unknown_frames;
    int           dropped_out;        // segments to the engine lost on purpose
    int           expect_errors;      // provoked by a self-test, counted but not reported as errors
    string        log_prefix = "peer";

    function new();
      foreach (conn[i]) begin
        conn[i] = new();
        conn[i].port = 16'(9000 + i);
        conn[i].dut_port = 16'(40000 + i);
      end
    endfunction

    // checksum arithmetic kept separate from the reference model's
    static function bit [15:0] fold(bit [31:0] acc);
      acc = (acc & 32'hffff) + (acc >> 16);
      acc = (acc & 32'hffff) + (acc >> 16);
      return acc[15:0];
    endfunction

    static function bit [31:0] add_bytes(input bytes_t f, input int from, input int to_excl,
                                         input bit [31:0] acc);
      for (int i = from; i < to_excl; i++) acc += ((i - from) & 1) ? {24'd0, f[i]} : {16'd0, f[i], 8'd0};
      return acc;
    endfunction

    static function bit [15:0] ip_checksum(input bytes_t f, input int ip, input int ihl);
      return ~fold(add_bytes(f, ip, ip + ihl, 32'd0));
    endfunction

    static function bit [31:0] pseudo(input bytes_t f, input int ip, input int tcp_len);
      bit [31:0] acc;
      acc = add_bytes(f, ip + 12, ip + 20, 32'd0);
      return acc + 32'd6 + tcp_len;
    endfunction

    // Sum over the segment, checksum field included; 0xFFFF when it verifies
    static function bit [15:0] tcp_verify_sum(input bytes_t f, input int ip, input int tcp, input int tcp_len);
      return fold(add_bytes(f, tcp, tcp + tcp_len, pseudo(f, ip, tcp_len)));
    endfunction

    function void report(string what);
      if (expect_errors > 0) begin
        expect_errors--;
        $display("%s: expected: %s", log_prefix, what);
      end else $error("%s: %s", log_prefix, what);
    endfunction

    function int find_conn(bit [15:0] src_port, bit [15:0] dst_port);
      foreach (conn[i]) if (conn[i].dut_port == src_port && conn[i].port == dst_port) return i;
      return -1;
    endfunction

    // Frame from the engine, FCS removed
    function void receive(bytes_t f, longint now);
      int e, ip, ihl, tcp, tcp_len, doff, len, s;
      bit [31:0] seq, ack;
      bit [7:0] flags;
      bit [15:0] wnd;
      mst_peer_conn c;
      bit ts_seen;
      bit [31:0] tsval;

      e = 12;
      if (f.size() < 54) begin
        unknown_frames++;
        return;
      end
      if ({f[12], f[13]} == 16'h8100) e = 16;
      if ({f[e], f[e+1]} != 16'h0800) begin
        unknown_frames++;
        return;
      end
      ip = e + 2;
      ihl = 4 * f[ip][3:0];
      tcp = ip + ihl;
      tcp_len = {f[ip+2], f[ip+3]} - ihl;
      if (f[ip+9] != 8'd6 || tcp + tcp_len > f.size()) begin
        unknown_frames++;
        return;
      end
      if (ip_checksum(f, ip, ihl) != 16'h0000 || tcp_verify_sum(f, ip, tcp, tcp_len) != 16'hffff) begin
        checksum_errors++;
        report($sformatf("checksum error in a frame from the engine at edge %0d", now));
        return;
      end
      s = find_conn({f[tcp], f[tcp+1]}, {f[tcp+2], f[tcp+3]});
      if (s < 0) begin
        unknown_frames++;
        return;
      end
      c = conn[s];
      if (c.scripted) c.frames_in.push_back(f);
      seq = {f[tcp+4], f[tcp+5], f[tcp+6], f[tcp+7]};
      ack = {f[tcp+8], f[tcp+9], f[tcp+10], f[tcp+11]};
      doff = 4 * f[tcp+12][7:4];
      flags = f[tcp+13];
      wnd = {f[tcp+14], f[tcp+15]};
      len = tcp_len - doff;

      // options
      ts_seen = 1'b0;
      for (int i = tcp + 20; i < tcp + doff;) begin
        if (f[i] == 0) break;
        if (f[i] == 1) begin
          i++;
          continue;
        end
        if (f[i] == 3 && flags[1]) c.dut_wscale = f[i+2][3:0];
        if (f[i] == 2 && flags[1]) c.dut_mss = {f[i+2], f[i+3]};
        if (f[i] == 8) begin
          ts_seen = 1'b1;
          tsval = {f[i+2], f[i+3], f[i+4], f[i+5]};
        end
        i += (f[i+1] < 2) ? 2 : int'(f[i+1]);
      end

      // incoming impairments apply to data only
      if (len > 0 && !flags[1]) begin
        foreach (drop_in_seq[k])
          if (drop_in_seq[k] == seq) begin
            drop_in_seq.delete(k);
            $display("%s: dropped segment SEQ %08h of session %0d", log_prefix, seq, s);
            return;
          end
        if (drop_in_count > 0) begin
          drop_in_count--;
          $display("%s: dropped segment SEQ %08h of session %0d", log_prefix, seq, s);
          return;
        end
        if (drop_in_percent > 0 && $urandom_range(99) < drop_in_percent) return;
      end

      if (c.scripted) return;
      if (flags[2]) begin
        c.rsts++;
        c.state = PEER_CLOSED;
        return;
      end
      if (ts_seen) c.ts_recent = tsval;

      // SYN from the engine
      if (flags[1] && !flags[4]) begin
        c.irs = seq;
        c.rcv_nxt = seq + 1;
        c.ts_on = ts_seen && c.ts_offer;
        c.snd_nxt = c.iss;
        c.snd_una = c.iss;
        c.stream.delete();
        c.held.delete();
        c.stream_len = 0;
        c.state = PEER_SYN_RCVD;
        send(s, c.iss, c.rcv_nxt, 8'h12, c.window, none, 1'b1, now);
        c.snd_nxt = c.iss + 1;
        c.out_data.delete();
        c.out_base = c.snd_nxt;
        c.resend_nxt = c.snd_nxt;
        c.send_edge_valid = 1'b0;
        c.rto_backoff = 0;
        c.dup_acks = 0;
        return;
      end
      if (flags[1] && flags[4]) begin
        c.irs = seq;
        c.rcv_nxt = seq + 1;
        c.ts_on = ts_seen && c.ts_offer;
        c.snd_una = ack;
        c.state = PEER_ESTABLISHED;
        send(s, c.snd_nxt, c.rcv_nxt, 8'h10, c.window, none, 1'b0, now);
        return;
      end
      if (flags[4]) begin
        if ($signed(ack - c.snd_una) > 0) c.snd_una = ack;
        if (c.state == PEER_SYN_RCVD) c.state = PEER_ESTABLISHED;
        if (c.state == PEER_LAST_ACK && ack == c.snd_nxt) c.state = PEER_CLOSED;
        c.dut_window = {16'd0, wnd} << c.dut_wscale;
        if (c.out_on) out_ack(c, ack, c.dut_window, len, now);
      end

      // payload
      if (len > 0 || flags[0]) begin
        bit [31:0] offset;
        c.segments++;
        if ($signed(seq - c.rcv_nxt) < 0) begin
          if (len <= 1 && seq == c.rcv_nxt - 1) begin
            c.probes++;
            c.probe_edges.push_back(now);
          end else begin
            c.retransmissions++;
            for (int i = 0; i < len; i++) begin
              offset = seq + i - c.irs - 1;
              if (c.stream.exists(offset) && c.stream[offset] != f[tcp+doff+i]) begin
                c.retransmit_mismatches++;
                report($sformatf("session %0d retransmitted byte at SEQ %08h differs from the original", s, seq + i));
                break;
              end
            end
          end
          if ($signed(seq + len - c.rcv_nxt) > 0) begin
            for (int i = 0; i < len; i++) begin
              offset = seq + i - c.irs - 1;
              if (keep_stream && !c.stream.exists(offset)) c.stream[offset] = f[tcp+doff+i];
            end
            c.rcv_nxt = seq + len;
            c.stream_len = c.rcv_nxt - c.irs - 1;
          end
        end else if (seq == c.rcv_nxt) begin
          if (keep_stream) for (int i = 0; i < len; i++) c.stream[seq + i - c.irs - 1] = f[tcp+doff+i];
          c.rcv_nxt = seq + len;
          c.stream_len = c.rcv_nxt - c.irs - 1;
          if (flags[0]) begin
            c.fins++;
            c.rcv_nxt += 1;
            if (c.state == PEER_ESTABLISHED) c.state = auto_close ? PEER_LAST_ACK : PEER_CLOSE_WAIT;
            else if (c.state == PEER_FIN_WAIT) c.state = PEER_TIME_WAIT;
          end
        end else if (len > 0) begin
          // kept out of order like a real receiver, and still answered with a duplicate ACK
          for (int i = 0; i < len; i++) begin
            offset = seq + i - c.irs - 1;
            c.held[offset] = 1'b1;
            if (keep_stream && !c.stream.exists(offset)) c.stream[offset] = f[tcp+doff+i];
          end
        end

        // a filled hole moves RCV.NXT over the bytes held above it
        while (c.held.size() > 0 && !flags[0]) begin
          offset = c.rcv_nxt - c.irs - 1;
          if (c.held.exists(offset)) begin
            c.held.delete(offset);
            c.rcv_nxt += 1;
            c.stream_len = c.rcv_nxt - c.irs - 1;
          end else if (c.held.first(offset) && $signed(offset - (c.rcv_nxt - c.irs - 1)) < 0) c.held.delete(offset);
          else break;
        end
        if (ack_every_segment || flags[0] || $signed(seq - c.rcv_nxt) >= 0)
          send(s, c.snd_nxt, c.rcv_nxt, (flags[0] && auto_close && c.state == PEER_LAST_ACK) ? 8'h11 : 8'h10,
               c.window, none, 1'b0, now);
        if (flags[0] && auto_close && c.state == PEER_LAST_ACK) c.snd_nxt += 1;
      end else if (len == 0 && seq == c.rcv_nxt - 1) begin
        c.probes++;
        c.probe_edges.push_back(now);
        send(s, c.snd_nxt, c.rcv_nxt, 8'h10, c.window, none, 1'b0, now);
      end
    endfunction

    // COMMANDS

    function void send_data(int s, bytes_t payload, longint now);
      send(s, conn[s].snd_nxt, conn[s].rcv_nxt, 8'h18, conn[s].window, payload, 1'b0, now);
      conn[s].snd_nxt += payload.size();
    endfunction

    function void send_ack(int s, longint now);
      send(s, conn[s].snd_nxt, conn[s].rcv_nxt, 8'h10, conn[s].window, none, 1'b0, now);
    endfunction

    function void send_dup_acks(int s, int count, longint now);
      repeat (count) send_ack(s, now);
    endfunction

    function void set_window(int s, bit [15:0] w, longint now, bit announce = 1'b1);
      conn[s].window = w;
      if (!announce) return;
      if (drop_window_updates) begin
        $display("%s: window update of session %0d lost", log_prefix, s);
        return;
      end
      send_ack(s, now);
    endfunction

    function void send_fin(int s, longint now);
      send(s, conn[s].snd_nxt, conn[s].rcv_nxt, 8'h11, conn[s].window, none, 1'b0, now);
      conn[s].snd_nxt += 1;
      conn[s].state = PEER_FIN_WAIT;
    endfunction

    function void send_rst(int s, longint now);
      send(s, conn[s].snd_nxt, 32'd0, 8'h04, 16'd0, none, 1'b0, now);
      conn[s].state = PEER_CLOSED;
    endfunction

    function void send_syn(int s, longint now);
      conn[s].snd_nxt = conn[s].iss;
      send(s, conn[s].iss, 32'd0, 8'h02, conn[s].window, none, 1'b1, now);
      conn[s].snd_nxt = conn[s].iss + 1;
      conn[s].state = PEER_SYN_SENT;
    endfunction

    // Queue a frame built elsewhere (scapy cases) without touching peer state
    function void send_raw(int s, bytes_t frame, longint now);
      enqueue(s, frame, now);
    endfunction

    // PAYLOAD TOWARD THE ENGINE

    // An ACK of the engine frees acknowledged payload and moves the right edge. Three pure
    // duplicates, or the timer, send everything unacknowledged again, since the engine keeps
    // no segment that arrives out of order.
    function void out_ack(mst_peer_conn c, bit [31:0] ack, bit [31:0] window, int len, longint now);
      bit [31:0] edge_shown;
      edge_shown = ack + window;
      if (!c.send_edge_valid || $signed(edge_shown - c.send_edge) > 0) c.send_edge = edge_shown;
      c.send_edge_valid = 1'b1;
      if ($signed(ack - c.out_base) > 0 && $signed(ack - c.snd_nxt) <= 0) begin
        int unsigned n;
        n = ack - c.out_base;
        if (n > c.out_data.size()) n = c.out_data.size();
        // Popped, not sliced: Verilator 5.052 keeps one byte of q[n:$] when n is the queue's size,
        // and the peer would send that byte again as new data.
        repeat (n) void'(c.out_data.pop_front());
        c.out_base = ack;
        if ($signed(c.resend_nxt - ack) < 0) c.resend_nxt = ack;
        c.rto_backoff = 0;
        c.rto_due = now + out_rto_edges;
        c.dup_acks = 0;
      end else if (ack == c.out_base && len == 0 && c.snd_nxt != c.out_base) begin
        c.dup_acks++;
        if (c.dup_acks == 3) c.resend_nxt = c.out_base;
      end
    endfunction

    function void queue_data(int s, bytes_t payload, longint now);
      mst_peer_conn c;
      c = conn[s];
      if (c.snd_nxt == c.out_base && c.resend_nxt == c.out_base) c.rto_due = now + out_rto_edges;
      foreach (payload[i]) c.out_data.push_back(payload[i]);
    endfunction

    function bit out_pending(int s);
      return conn[s].out_data.size() > 0;
    endfunction

    // One segment of session s if one is due: a resend below SND.NXT first, then new payload.
    // New payload stays one byte short of the right edge, so a pure ACK at SND.NXT always lies
    // inside the engine's window and is never taken for an old segment.
    function bit pump(int s, longint now);
      mst_peer_conn c;
      bytes_t payload;
      int unsigned offset, len, room, limit;
      bit resend;
      c = conn[s];
      if (!c.out_on || c.state != PEER_ESTABLISHED || !c.send_edge_valid) return 1'b0;
      if (c.snd_nxt != c.out_base && now >= c.rto_due) begin
        c.resend_nxt = c.out_base;
        c.out_timeouts++;
        if (c.rto_backoff < 8) c.rto_backoff++;
        c.rto_due = now + (((out_rto_edges << c.rto_backoff) > out_rto_limit) ? out_rto_limit : (out_rto_edges << c.rto_backoff));
      end
      limit = c.dut_mss;
      if (limit > out_segment_max) limit = out_segment_max;
      if (c.ts_on) limit -= 12;
      resend = $signed(c.resend_nxt - c.snd_nxt) < 0;
      if (resend) begin
        offset = c.resend_nxt - c.out_base;
        len = c.snd_nxt - c.resend_nxt;
      end else begin
        offset = c.snd_nxt - c.out_base;
        if (offset >= c.out_data.size()) return 1'b0;
        len = c.out_data.size() - offset;
        room = ($signed(c.send_edge - 1 - c.snd_nxt) > 0) ? c.send_edge - 1 - c.snd_nxt : 0;
        if (len > room) len = room;
      end
      if (len > limit) len = limit;
      if (len == 0) return 1'b0;
      for (int unsigned i = 0; i < len; i++) payload.push_back(c.out_data[offset+i]);
      send(s, c.out_base + offset, c.rcv_nxt, 8'h18, c.window, payload, 1'b0, now);
      c.out_segments++;
      if (resend) begin
        c.resend_nxt += len;
        c.out_resent++;
      end else begin
        if (c.snd_nxt == c.out_base) c.rto_due = now + out_rto_edges;
        c.snd_nxt += len;
        c.resend_nxt = c.snd_nxt;
        c.out_bytes += len;
      end
      return 1'b1;
    endfunction

    // FRAME BUILDING

    function void send(int s, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags, bit [15:0] wnd,
                       bytes_t payload, bit syn_options, longint now);
      mst_peer_conn c;
      bytes_t f;
      int ip, tcp, tcp_len, optlen;
      bit [15:0] sum;
      bit syn_ts;

      c = conn[s];
      syn_ts = syn_options && (flags[4] ? c.ts_on : c.ts_offer);
      optlen = syn_options ? (syn_ts ? 20 : 8) : (c.ts_on ? 12 : 0);
      for (int i = 40; i >= 0; i -= 8) f.push_back(c.dut_mac[i+:8]);
      for (int i = 40; i >= 0; i -= 8) f.push_back(c.mac[i+:8]);
      if (c.vlan_en) f = {f, 8'h81, 8'h00, c.vlan_tci[15:8], c.vlan_tci[7:0]};
      f = {f, 8'h08, 8'h00};
      ip = f.size();
      tcp_len = 20 + optlen + payload.size();
      f = {f, 8'h45, 8'h00, 8'((20 + tcp_len) >> 8), 8'(20 + tcp_len), c.ip_id[15:8], c.ip_id[7:0],
           8'h40, 8'h00, 8'd64, 8'd6, 8'h00, 8'h00};
      c.ip_id++;
      for (int i = 24; i >= 0; i -= 8) f.push_back(c.ip[i+:8]);
      for (int i = 24; i >= 0; i -= 8) f.push_back(c.dut_ip[i+:8]);
      sum = ip_checksum(f, ip, 20);
      f[ip+10] = sum[15:8];
      f[ip+11] = sum[7:0];
      tcp = f.size();
      f = {f, c.port[15:8], c.port[7:0], c.dut_port[15:8], c.dut_port[7:0]};
      for (int i = 24; i >= 0; i -= 8) f.push_back(seq[i+:8]);
      for (int i = 24; i >= 0; i -= 8) f.push_back(ack[i+:8]);
      f = {f, 8'((20 + optlen) << 2), flags, wnd[15:8], wnd[7:0], 8'h00, 8'h00, 8'h00, 8'h00};
      if (syn_options) begin
        // Each item is a byte of its own. Verilator makes one queue element of every operand of a
        // nested concatenation here, which would spread the window scale over two bytes.
        f = {f, 8'd2, 8'd4, c.mss[15:8], c.mss[7:0], 8'd1, 8'd3, 8'd3, 8'(c.wscale)};
        if (syn_ts) begin
          f = {f, 8'd1, 8'd1, 8'd8, 8'd10};
          for (int i = 24; i >= 0; i -= 8) f.push_back(ts_clock[i+:8]);
          for (int i = 24; i >= 0; i -= 8) f.push_back(c.ts_recent[i+:8]);
        end
      end else if (c.ts_on) begin
        f = {f, 8'd1, 8'd1, 8'd8, 8'd10};
        for (int i = 24; i >= 0; i -= 8) f.push_back(ts_clock[i+:8]);
        for (int i = 24; i >= 0; i -= 8) f.push_back(c.ts_recent[i+:8]);
      end
      foreach (payload[i]) f.push_back(payload[i]);
      sum = ~fold(add_bytes(f, tcp, tcp + tcp_len, pseudo(f, ip, tcp_len)));
      f[tcp+16] = sum[15:8];
      f[tcp+17] = sum[7:0];
      enqueue(s, f, now);
    endfunction

    function void enqueue(int s, bytes_t f, longint now);
      peer_out_t o;
      if (drop_out_count > 0) begin
        drop_out_count--;
        return;
      end
      if (drop_out_percent > 0 && $urandom_range(99) < drop_out_percent) begin
        dropped_out++;
        return;
      end
      o.release_edge = now + delay_edges + ((delay_jitter > 0) ? $urandom_range(delay_jitter) : 0);
      o.session = s;
      o.frame = f;
      if (reorder_percent > 0 && out_queue.size() > 0 && $urandom_range(99) < reorder_percent) begin
        o.release_edge = out_queue[$].release_edge;
        out_queue[$].release_edge = o.release_edge + 1;
        out_queue.insert(out_queue.size() - 1, o);
      end else out_queue.push_back(o);
      if (duplicate_percent > 0 && $urandom_range(99) < duplicate_percent) begin
        o.release_edge += 1;
        out_queue.push_back(o);
      end
    endfunction

    // Frame from the engine through the incoming delay, duplication and reordering
    function void deliver(bytes_t f, longint now);
      peer_out_t o;
      if (delay_in_edges == 0 && delay_in_jitter == 0 && duplicate_in_percent == 0 && reorder_in_percent == 0) begin
        receive(f, now);
        return;
      end
      o.release_edge = now + delay_in_edges + ((delay_in_jitter > 0) ? $urandom_range(delay_in_jitter) : 0);
      o.session = -1;
      o.frame = f;
      if (reorder_in_percent > 0 && in_queue.size() > 0 && $urandom_range(99) < reorder_in_percent) begin
        o.release_edge = in_queue[$].release_edge;
        in_queue[$].release_edge = o.release_edge + 1;
        in_queue.insert(in_queue.size() - 1, o);
      end else in_queue.push_back(o);
      if (duplicate_in_percent > 0 && $urandom_range(99) < duplicate_in_percent) begin
        o.release_edge += 1;
        in_queue.push_back(o);
      end
    endfunction

    function void service_in(longint now);
      int best;
      forever begin
        best = -1;
        foreach (in_queue[i])
          if (in_queue[i].release_edge <= now && (best < 0 || in_queue[i].release_edge < in_queue[best].release_edge)) best = i;
        if (best < 0) return;
        receive(in_queue[best].frame, now);
        in_queue.delete(best);
      end
    endfunction

    // Frames whose release edge has come, in release order
    function bit pop_due(longint now, output bytes_t f);
      int best;
      best = -1;
      foreach (out_queue[i])
        if (out_queue[i].release_edge <= now && (best < 0 || out_queue[i].release_edge < out_queue[best].release_edge))
          best = i;
      if (best < 0) return 1'b0;
      f = out_queue[best].frame;
      out_queue.delete(best);
      return 1'b1;
    endfunction

    // Bytes received in order from the engine on session s, from offset 0
    function bytes_t received_stream(int s);
      bytes_t b;
      for (int unsigned i = 0; i < conn[s].stream_len; i++) b.push_back(conn[s].stream.exists(i) ? conn[s].stream[i] : 8'h00);
      return b;
    endfunction
  endclass

endpackage
