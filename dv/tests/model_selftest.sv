`timescale 1ns / 1ps

module mst_model_selftest;

  import mst_types_pkg::*;
  import mst_model_pkg::*;
  import mst_throttle_pkg::*;

  `include "mst_defs.vh"

  int    errors;
  int    checks;
  string cases_dir;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic bytes_t text_bytes(string s);
    bytes_t b;
    for (int i = 0; i < s.len(); i++) b.push_back(s[i]);
    return b;
  endfunction

  function automatic bytes_t part(input bytes_t b, input int start, input int len);
    bytes_t p;
    for (int i = 0; i < len; i++) p.push_back(b[start+i]);
    return p;
  endfunction

  // ARITHMETIC

  task automatic arithmetic_vectors();
    bytes_t b;
    rtt_state_t r;

    // RFC 1071 section 3 example
    b = '{8'h00, 8'h01, 8'hf2, 8'h03, 8'hf4, 8'hf5, 8'hf6, 8'hf7};
    check(ones_sum(b, 0, 8) == 16'hddf2, $sformatf("RFC 1071 example sums to %04h", ones_sum(b, 0, 8)));
    check(ones_sum(b, 1, 3) == 16'h04f2, "odd start sum");
    check(aligned_sum(b, 1, 3) == 16'hf204, "odd start sum after rotation");
    check(ones_add(16'hffff, 16'h0001) == 16'h0001, "end-around carry");
    check(ones_add(16'hffff, 16'h0000) == 16'hffff, "negative zero kept");
    check(ones_add(16'h0000, 16'h0000) == 16'h0000, "positive zero kept");
    b = '{8'hff, 8'hff, 8'hff, 8'hff};
    check(ones_sum(b, 0, 4) == 16'hffff, "sum of 0xFFFF words stays 0xFFFF");

    b = text_bytes("123456789");
    check(crc32(b, 9) == 32'hcbf43926, $sformatf("CRC-32 check value %08h", crc32(b, 9)));

    check(seq_lt(32'hffff_ff00, 32'h0000_0010), "SEQ below across the wrap");
    check(!seq_lt(32'h0000_0010, 32'hffff_ff00), "SEQ above across the wrap");
    check(seq_le(32'h8000_0000, 32'h8000_0000) && !seq_lt(32'h8000_0000, 32'h8000_0000), "SEQ equal");
    check(seq_gt(32'h0000_0000, 32'hffff_ffff), "SEQ successor of 2^32-1");
    check(usable_window(32'd1000, 32'd4000, 32'hffff_fff0, 32'hffff_ff00) == 32'd760, "usable window across the wrap");
    check(usable_window(32'd100, 32'd4000, 32'd300, 32'd100) == 32'd0, "usable window saturates at zero");

    // RFC 6298 with S = 8 SRTT and V = 4 RTTVAR, vectors worked by hand from the specification
    r = '0;
    r = rtt_update(r, 32'd100, 32'd1, 32'd100000);
    check(r.srtt == 800 && r.rttvar == 200 && r.rto == 300, $sformatf("first RTT sample %0d %0d %0d", r.srtt, r.rttvar, r.rto));
    r = rtt_update(r, 32'd60, 32'd1, 32'd100000);
    check(r.srtt == 760 && r.rttvar == 190 && r.rto == 285, $sformatf("second RTT sample %0d %0d %0d", r.srtt, r.rttvar, r.rto));
    r = rtt_update(r, 32'd7, 32'd1, 32'd100000);
    check(r.srtt == 672 && r.rttvar == 231 && r.rto == 315, $sformatf("third RTT sample %0d %0d %0d", r.srtt, r.rttvar, r.rto));
    r = rtt_update(r, 32'd3, 32'd1, 32'd100000);
    check(r.srtt == 591 && r.rttvar == 255 && r.rto == 328, $sformatf("fourth RTT sample %0d %0d %0d", r.srtt, r.rttvar, r.rto));
    r = rtt_update(r, 32'd0, 32'd400, 32'd100000);
    check(r.rto == 400, "RTO raised to RTO_MIN");
    r = rtt_update(r, 32'hffff_ffff, 32'd1, 32'd1000);
    check(r.rto == 1000, "sample saturated and RTO clamped to RTO_MAX");
    check(rto_timeout(32'd300, 1, 32'd1000) == 32'd600 && rto_timeout(32'd600, 2, 32'd1000) == 32'd1000 &&
          rto_timeout(32'd1, 40, 32'hffff_ffff) == 32'd32768, "RTO backoff, ceiling and saturation at 15");
    check(persist_interval(32'd100, 1, 32'd1000) == 32'd100 && persist_interval(32'd100, 3, 32'd1000) == 32'd400 &&
          persist_interval(32'd100, 5, 32'd1000) == 32'd1000 && persist_interval(32'd2000, 1, 32'd1000) == 32'd1000,
          "persist interval base, doubling and ceiling");
  endtask

  // RESET REPLIES, REPLY LIMITS AND SEND MSS, worked by hand
  task automatic protocol_vectors();
    tcp_fields_t h;
    rst_reply_t r;
    mst_reply_limiter limiter;
    bit granted[$], expected[$];
    h = '{default: 0};
    h.seq = 32'h2000_0000;
    h.ack = 32'h3000_0000;
    h.flags = 8'h10;
    r = unmatched_reply(h, 8);
    check(r.send && r.seq == 32'h3000_0000 && r.flags == 8'h04, "reset to an ACK takes SEG.ACK");
    h.flags = 8'h03;
    r = unmatched_reply(h, 10);
    check(r.send && r.seq == 0 && r.ack == 32'h2000_000c && r.flags == 8'h14, "reset to SYN, FIN and 10 bytes acks 12");
    h.flags = 8'h14;
    r = unmatched_reply(h, 0);
    check(!r.send, "no reset to a reset");

    limiter = new(3, 8);
    expected = '{1, 1, 1, 0, 0, 1, 1, 1};
    for (int t = 1; t <= 5; t++) granted.push_back(limiter.request(t));
    granted.push_back(limiter.request(8));
    granted.push_back(limiter.request(23));
    granted.push_back(limiter.request(24));
    check(granted == expected && limiter.granted == 6 && limiter.refused == 2,
          "three grants per window of 8 ticks, restarts on ticks 8 and 16 and 24");
    limiter.set(0, 8, 24);
    check(!limiter.request(25), "a limit of 0 grants none");

    check(effective_send_mss(536, 1460, 1'b0) == 536 && effective_send_mss(536, 1460, 1'b1) == 524 &&
          effective_send_mss(0, 0, 1'b0) == 536 && effective_send_mss(9000, 9000, 1'b0) == 1460 &&
          effective_send_mss(10, 1460, 1'b1) == 0, "effective send MSS");
  endtask

  // MSS OPTION AND CONGESTION WINDOW, worked by hand from RFC 5681
  task automatic congestion_vectors();
    mst_session_cfg cfg;
    mst_cwnd_model w;
    tcp_fields_t h;
    bytes_t o;
    h = '{default: 0};
    cfg = new();
    cfg.mss = 0;
    o = syn_options(cfg, h);
    check(o[0] == 2 && o[1] == 4 && o[2] == 8'h02 && o[3] == 8'h18, "SYN of a session with MSS register 0 offers 536");
    cfg.mss = 9000;
    o = syn_options(cfg, h);
    check(o[2] == 8'h23 && o[3] == 8'h28, "SYN offers the MSS register");

    check(initial_window(1460) == 4380 && initial_window(1448) == 4344 && initial_window(524) == 2096 &&
          initial_window(1095) == 4380 && initial_window(1096) == 3288 && initial_window(2190) == 6570 &&
          initial_window(2191) == 4382, "initial window steps above 1,095 and 2,190 bytes");
    check(loss_ssthresh(256, 1460) == 2920 && loss_ssthresh(10000, 1460) == 5000, "ssthresh after a loss");

    w = new(1460);
    w.duplicate_ack(256);
    w.duplicate_ack(256);
    check(w.low == 4380 && w.high == 4380, "two duplicate ACKs leave cwnd");
    w.duplicate_ack(256);
    check(w.low == 7300 && w.high == 7300 && w.ssthresh == 2920, "third duplicate ACK");
    w.duplicate_ack(256);
    check(w.low == 8760 && w.high == 8760, "fourth duplicate ACK adds one SMSS");
    w.new_ack();
    check(w.low == 2920 && w.high == 2920, "new ACK ends fast recovery at ssthresh");
    w.timeout(64);
    check(w.low == 1460 && w.high == 1460 && w.ssthresh == 2920, "loss window after a timeout");
    w.new_ack();
    check(w.holds(1460) && w.holds(2920) && !w.holds(2921), "slow start grows by at most one SMSS per ACK");
  endtask

  // SCAPY FRAMES, ASCII AND FIX VECTORS

  task automatic file_vectors();
    int fd, frames, texts, fixes;
    string tag;
    fd = $fopen({cases_dir, "/model_frames.txt"}, "r");
    if (fd == 0) begin
      check(1'b0, "cannot read model_frames.txt");
      return;
    end
    void'($fgets(tag, fd));
    frames = 0;
    texts = 0;
    fixes = 0;
    while ($fscanf(fd, "%s", tag) == 1 && tag != "E") begin
      if (tag == "F") begin
        mst_session_cfg cfg;
        tcp_fields_t h;
        int vlan, ts, syn, plen, flen;
        bit [15:0] tci;
        bytes_t payload, frame, built, on_wire;
        bit [7:0] b;
        parsed_t p;
        cfg = new();
        cfg.wscale = 4'd7;
        void'($fscanf(fd, "%d %h %d %d %h %h %h %h %h %h %h %d %d", vlan, tci, ts, syn, h.seq, h.ack, h.flags,
                      h.window, h.tsval, h.tsecr, h.ip_id, plen, flen));
        cfg.vlan_en = vlan;
        cfg.vlan_tci = tci;
        cfg.ts_on = ts;
        for (int i = 0; i < plen; i++) begin
          void'($fscanf(fd, "%h", b));
          payload.push_back(b);
        end
        for (int i = 0; i < flen; i++) begin
          void'($fscanf(fd, "%h", b));
          frame.push_back(b);
        end
        built = build_frame(cfg, h, payload);
        on_wire = wire_frame(built);
        check(on_wire == frame, $sformatf("frame %0d differs from scapy", frames));
        p = parse_frame(built);
        check(p.ok && p.ip_sum_ok && p.tcp_sum_ok && p.h.seq == h.seq && p.payload_len == plen,
              $sformatf("frame %0d does not parse back", frames));
        if (frames == 0) check({built[50], built[51]} == 16'h0000, "frame with a 0xFFFF sum carries 0x0000");
        frames++;
      end else if (tag == "A") begin
        bit [63:0] value;
        int width, scale, plus, fits;
        bytes_t expected, text;
        bit [7:0] b;
        bit ok;
        void'($fscanf(fd, "%h %d %d %d %d", value, width, scale, plus, fits));
        if (fits)
          for (int i = 0; i < width; i++) begin
            void'($fscanf(fd, "%h", b));
            expected.push_back(b);
          end
        else void'($fscanf(fd, "%h", b));
        ok = format_ascii(longint'(value), width, scale, plus, text);
        check(ok == fits && (!fits || text == expected),
              $sformatf("ASCII %0d width %0d scale %0d", longint'(value), width, scale));
        texts++;
      end else if (tag == "X") begin
        int n;
        bytes_t raw, filled;
        bit [7:0] b;
        mst_template t;
        void'($fscanf(fd, "%d", n));
        for (int i = 0; i < n; i++) begin
          void'($fscanf(fd, "%h", b));
          raw.push_back(b);
        end
        for (int i = 0; i < n; i++) begin
          void'($fscanf(fd, "%h", b));
          filled.push_back(b);
        end
        t = new();
        t.payload = raw;
        t.fix_en = 1'b1;
        check(t.committed_payload() == filled, "FIX BodyLength and CheckSum differ from the reference");
        fixes++;
      end
    end
    $fclose(fd);
    check(frames > 40 && texts > 200 && fixes == 2, $sformatf("read %0d frames, %0d texts, %0d FIX messages", frames, texts, fixes));
  endtask

  // BALANCE SLOT AND FIX TRAILER

  function automatic bit same_sum(bit [15:0] a, bit [15:0] b);
    return a == b || (a == 16'h0000 && b == 16'hffff) || (a == 16'hffff && b == 16'h0000);
  endfunction

  task automatic template_properties();
    for (int n = 0; n < 500; n++) begin
      mst_template t;
      bytes_t base, sent;
      bit [63:0] values[FIELDS];
      bit present[FIELDS];
      int cursor, length;
      length = $urandom_range(40, 256);
      t = new();
      for (int i = 0; i < length; i++) t.payload.push_back(8'($urandom));
      cursor = $urandom_range(0, 5);
      for (int f = 0; f < FIELDS; f++) begin
        bit ascii;
        ascii = $urandom_range(1);
        t.field[f].valid = 1'b1;
        t.field[f].offset = cursor;
        t.field[f].kind = ascii ? MST_FK_ASCII : 2'($urandom_range(1));
        t.field[f].width = ascii ? $urandom_range(4, 12) : (1 << $urandom_range(3));
        t.field[f].scale = ascii ? $urandom_range(0, 2) : 0;
        t.field[f].limit = ascii ? 64'd99 : 64'hffff_ffff_ffff_ffff;
        values[f] = ascii ? 64'($urandom_range(0, 99)) : {$urandom, $urandom};
        present[f] = 1'b1;
        cursor += t.field[f].width + $urandom_range(0, 3);
        if (cursor + 18 > length) begin
          t.field[f].valid = 1'b0;
          break;
        end
      end
      t.balance_en = 1'b1;
      t.balance_offset = $urandom_range(cursor + 16 > length - 2 ? length - 2 : cursor + 16, length - 2);
      base = t.committed_payload();
      sent = t.render(values, present);
      check(same_sum(ones_sum(sent, 0, sent.size()), ones_sum(base, 0, base.size())),
            $sformatf("balance slot at %0d does not keep the payload sum", t.balance_offset));
    end

    // FIX trailer after late fields
    begin
      mst_template t;
      bytes_t sent;
      bit [63:0] values[FIELDS];
      bit present[FIELDS];
      int trailer, sum;
      string text;
      text = {"8=FIX.4.4", "\001", "9=000", "\001", "35=D", "\001", "38=00000000", "\001", "44=0000000.00", "\001",
              "10=000", "\001"};
      t = new();
      t.payload = text_bytes(text);
      t.fix_en = 1'b1;
      t.field[0] = '{1'b1, 24, MST_FK_ASCII, 8, 0, 1'b0, 64'd99999999};
      t.field[1] = '{1'b1, 36, MST_FK_ASCII, 10, 2, 1'b0, 64'd9999999};
      values[0] = 64'd1500;
      values[1] = 64'(-12345);
      present[0] = 1'b1;
      present[1] = 1'b1;
      present[2] = 1'b0;
      present[3] = 1'b0;
      sent = t.render(values, present);
      trailer = fix_trailer(sent);
      sum = 0;
      for (int i = 0; i < trailer; i++) sum += sent[i];
      sum = sum % 256;
      check(sent[trailer+3] == 8'h30 + sum / 100 && sent[trailer+4] == 8'h30 + (sum % 100) / 10 &&
            sent[trailer+5] == 8'h30 + sum % 10, $sformatf("FIX CheckSum after late fields, sum %0d", sum));
      check(part(sent, 24, 8) == text_bytes("00001500") && part(sent, 36, 10) == text_bytes("-000123.45"),
            "FIX late fields placed");
      check(part(sent, 12, 3) == text_bytes("031"), "FIX BodyLength");
    end
  endtask

  // ORDER OUTCOMES AND DEADLINES

  task automatic outcome_rules();
    mst_session_cfg cfg;
    mst_template t;
    mst_order o;
    longint decided;
    int deadline;
    cfg = new();
    t = new();
    for (int i = 0; i < 64; i++) t.payload.push_back(8'h41);
    t.field[0] = '{1'b1, 40, MST_FK_BIN_BE, 4, 0, 1'b0, 64'hffff_ffff};

    // wire positions: checksum at byte 50, payload at 54, field at 94
    check(byte_leave_offset(50, 1'b0) == 7 && byte_leave_offset(50, 1'b1) == 7, "checksum word");
    check(field_deadline(cfg, t, 0, 1'b0) == 3, "binary field bounded by the checksum word");
    t.balance_en = 1'b1;
    t.balance_offset = 60;
    check(field_deadline(cfg, t, 0, 1'b0) == 10 && field_deadline(cfg, t, 0, 1'b1) == 11, "binary field on its own word");
    check(commit_deadline(cfg, 64, 1'b0) == 14 && commit_deadline(cfg, 64, 1'b1) == 15, "decision edge");
    deadline = field_deadline(cfg, t, 0, 1'b0);

    // field on its deadline, then one edge late
    o = new();
    o.arm_edge = 100;
    o.start_edge = 103;
    o.present[0] = 1'b1;
    o.field_edge[0] = 103 + deadline;
    o.commit_edge = 103 + deadline;
    check(order_outcome(cfg, t, o, decided) == MST_ST_SENT && decided == 117, "field on its deadline edge");
    o.field_edge[0] = 104 + deadline;
    o.commit_edge = 104 + deadline;
    check(order_outcome(cfg, t, o, decided) == MST_ST_LATE_MISS, "field one edge late");

    // commit and abort on one beat
    o.field_edge[0] = 101;
    o.commit_edge = 105;
    o.abort_edge = 105;
    check(order_outcome(cfg, t, o, decided) == MST_ST_ABORTED, "abort wins over commit on one beat");

    // abort on the decision edge, then one edge after it
    o.commit_edge = -1;
    o.abort_edge = 117;
    check(order_outcome(cfg, t, o, decided) == MST_ST_ABORTED, "abort on the decision edge");
    o.commit_edge = 110;
    o.abort_edge = 118;
    check(order_outcome(cfg, t, o, decided) == MST_ST_SENT, "abort after the decision");

    // range failure with commit on the same beat
    o.abort_edge = -1;
    o.commit_edge = 101;
    o.range_bad[0] = 1'b1;
    check(order_outcome(cfg, t, o, decided) == MST_ST_RANGE && decided == 102, "range failure wins over commit");

    // commit with a field missing, before any start
    o = new();
    o.commit_edge = 101;
    check(order_outcome(cfg, t, o, decided) == MST_ST_LATE_MISS, "commit with a field missing");

    // FIX ASCII field without a slot, due two edges before the start word
    t = new();
    for (int i = 0; i < 64; i++) t.payload.push_back(8'h30);
    t.fix_en = 1'b1;
    t.field[0] = '{1'b1, 20, MST_FK_ASCII, 8, 2, 1'b0, 64'd999999};
    check(field_deadline(cfg, t, 0, 1'b0) == -2 && field_deadline(cfg, t, 0, 1'b1) == -2, "FIX field before the start");
    o = new();
    o.arm_edge = 100;
    o.speculative = 1'b1;
    o.present[0] = 1'b1;
    o.field_edge[0] = 102;
    o.commit_edge = 102;
    check(ended_before_start(cfg, t, o, 103, MST_ST_LATE_MISS) && o.planned_start == 103 &&
          order_outcome(cfg, t, o, decided) == MST_ST_LATE_MISS && decided == 102, "FIX field missed at the start decision");
    o = new();
    o.arm_edge = 100;
    o.speculative = 1'b1;
    o.present[0] = 1'b1;
    o.field_edge[0] = 101;
    o.commit_edge = 101;
    check(!ended_before_start(cfg, t, o, 103, MST_ST_LATE_MISS) && o.planned_start < 0, "FIX field on its deadline");
  endtask

  // INITIAL SEQUENCE NUMBERS AND RECEIVE WINDOW

  task automatic sequence_and_window_vectors();
    bit [127:0] key;
    bytes_t m;
    mst_rx_window w;

    // appendix of the SipHash paper: key 00..0f, message 00..0e
    for (int i = 0; i < 16; i++) key[8*i+:8] = 8'(i);
    for (int i = 0; i < 15; i++) m.push_back(8'(i));
    check(siphash24(key, m) == 64'ha129ca6149be45e5, $sformatf("SipHash-2-4 paper vector gives %016h", siphash24(key, m)));

    m = '{8'h0a, 8'h00, 8'h00, 8'h01, 8'h9c, 8'h40, 8'h0a, 8'h00, 8'h00, 8'h02, 8'h23, 8'h28};
    check(iss_offset(key, 32'h0a00_0001, 16'd40000, 32'h0a00_0002, 16'd9000) == 32'(siphash24(key, m)),
          "ISS offset hashes the 4-tuple most significant byte first");
    check(iss_offset(key, 32'h0a00_0001, 16'd40000, 32'h0a00_0002, 16'd9000) !=
          iss_offset(key ^ 128'd1, 32'h0a00_0001, 16'd40000, 32'h0a00_0002, 16'd9000), "ISS offset follows the key");
    check(iss_clock(0) == 0 && iss_clock(3) == 0 && iss_clock(4) == 1 && iss_clock(64'h4_0000_0007) == 32'h0000_0001,
          "ISS clock steps every four ticks and wraps at 2^32");

    // unscaled: threshold min(8192 / 2, 1460)
    w = new(8192, 0, 1460);
    w.base = 32'd1000;
    check(w.threshold() == 1460, "threshold is the MSS below half the quota");
    check(w.syn_window(32'd1000) == 16'd8192 && w.right_adv == 32'd9192, "SYN window is the quota");
    check(w.ack_window(32'd6000) == 16'd3192, "data keeps the right edge");
    w.credit(1000);
    check(!w.update_due() && w.ack_window(32'd6000) == 16'd3192, "1000 bytes of credit stay hidden");
    w.credit(500);
    check(w.update_due() && w.ack_window(32'd6000) == 16'd4692 && w.right_adv == 32'd10692,
          "1500 bytes of credit reach the threshold");
    w = new(600, 0, 0);
    check(w.threshold() == 300, "threshold is half a small quota");
    w = new(2000, 0, 0);
    check(w.threshold() == 536, "an offered MSS of 0 counts as 536");

    // scale 7: the SYN is unscaled, the first ACK shows the whole quota
    w = new(262144, 7, 1460);
    w.base = 32'd0;
    check(w.syn_window(32'd0) == 16'd65535, "SYN window capped at 65535");
    check(w.ack_window(32'd0) == 16'd2048 && w.right_adv == 32'd262144, "first ACK shows the scaled quota");
    check(w.ack_window(32'd10240) == 16'd1968, "scaled window after 10240 bytes");
    w.credit(1280);
    check(w.ack_window(32'd10240) == 16'd1968, "scaled credit below the threshold stays hidden");
    w.credit(256);
    check(w.ack_window(32'd10240) == 16'd1980, "scaled credit at the threshold is shown");

    // unscaled quota above 65535
    w = new(131072, 0, 1460);
    w.base = 32'hffff_fff0;
    check(w.syn_window(32'hffff_fff0) == 16'd65535 && w.ack_window(32'hffff_fff0) == 16'd65535 &&
          w.right_adv == 32'hffff_fff0 + 32'd65535, "window field capped at 65535 across the wrap");

    check(syn_payload_taken(1'b1, 100, 8192) == 100 && syn_payload_taken(1'b1, 1400, 1000) == 1000 &&
          syn_payload_taken(1'b0, 100, 8192) == 0, "payload of a SYN-ACK taken up to the window, of a SYN never");
  endtask

  // REGISTER PORT ACROSS RESETS

  // Edges from..to on which nothing moves at the port
  function automatic void port_quiet(mst_reg_port_model m, longint from, longint to, bit rst = 1'b0, bit rst_bus = 1'b0);
    axil_edge_t p;
    for (longint e = from; e <= to; e++) begin
      p = '{default: '0};
      p.rst = rst;
      p.rst_bus = rst_bus;
      m.step(e, p);
    end
  endfunction

  function automatic axil_edge_t port_write(bit [19:0] addr, bit [31:0] data, bit address, bit with_data);
    axil_edge_t p;
    p = '{default: '0};
    p.awvalid = address;
    p.awready = address;
    p.awaddr = addr;
    p.wvalid = with_data;
    p.wready = with_data;
    p.wdata = data;
    p.wstrb = 4'hf;
    return p;
  endfunction

  function automatic axil_edge_t port_response(bit write, bit ready, bit [1:0] resp, bit [31:0] data = 0);
    axil_edge_t p;
    p = '{default: '0};
    p.bvalid = write;
    p.bready = write && ready;
    p.bresp = resp;
    p.rvalid = !write;
    p.rready = !write && ready;
    p.rresp = resp;
    p.rdata = data;
    return p;
  endfunction

  task automatic register_port_rules();
    localparam bit [19:0] RTO_MIN = MST_REG_GLOBAL + 20'h028;
    localparam bit [19:0] TX_BASE = MST_REG_DMA + 20'h010;
    mst_reg_port_model m;
    axil_edge_t p;

    // a global write starts on the edge after it is taken and answers one edge later
    m = new();
    port_quiet(m, 1, 9);
    m.step(10, port_write(RTO_MIN, 32'h0003_0000, 1'b1, 1'b1));
    port_quiet(m, 11, 12);
    m.step(13, port_response(1'b1, 1'b1, MST_RESP_OKAY));
    check(m.errors.size() == 0 && m.finished.size() == 1 && m.finished[0].start_edge == 11 &&
          m.finished[0].valid_edge == 12 && m.regs.regs[RTO_MIN].value == 32'h0003_0000, "global write served");

    // rst on the edge after the address: the data comes after rst and the write gets SLVERR
    port_quiet(m, 14, 19);
    m.step(20, port_write(RTO_MIN, 32'h0004_0000, 1'b1, 1'b0));
    port_quiet(m, 21, 23, 1'b1);
    m.step(24, port_write(RTO_MIN, 32'h0004_0000, 1'b0, 1'b1));
    port_quiet(m, 25, 26);
    m.step(27, port_response(1'b1, 1'b1, MST_RESP_SLVERR));
    check(m.errors.size() == 0 && m.finished[1].met_edge == 21 && m.finished[1].valid_edge == 26 &&
          m.regs.regs[RTO_MIN].value == 32'd1_000_000, "write met by rst answered SLVERR, register at its reset value");

    // a read in service when rst rises answers on the first edge of rst, and OKAY there is wrong
    port_quiet(m, 28, 29);
    m.step(30, port_write(RTO_MIN, 32'h0005_0000, 1'b1, 1'b1));
    port_quiet(m, 31, 32);
    m.step(33, port_response(1'b1, 1'b1, MST_RESP_OKAY));
    p = '{default: '0};
    p.arvalid = 1'b1;
    p.arready = 1'b1;
    p.araddr = TX_BASE;
    port_quiet(m, 34, 39);
    m.step(40, p);
    port_quiet(m, 41, 41);
    port_quiet(m, 42, 42, 1'b1);
    p = port_response(1'b0, 1'b1, MST_RESP_OKAY, 32'h0);
    p.rst = 1'b1;
    m.step(43, p);
    check(m.errors.size() == 1 && m.finished[3].met_edge == 42 && m.finished[3].valid_edge == 42,
          "a DMA read in service when rst rises is due on the first edge of rst and must get SLVERR");

    // a response valid before rst keeps its value and is delivered after it
    m = new();
    p = '{default: '0};
    p.arvalid = 1'b1;
    p.arready = 1'b1;
    p.araddr = RTO_MIN;
    m.step(50, p);
    port_quiet(m, 51, 52);
    for (longint e = 53; e <= 57; e++) begin
      p = port_response(1'b0, 1'b0, MST_RESP_OKAY, 32'd1_000_000);
      p.rst = e >= 54 && e <= 56;
      m.step(e, p);
    end
    m.step(58, port_response(1'b0, 1'b1, MST_RESP_OKAY, 32'd1_000_000));
    check(m.errors.size() == 0 && m.finished.size() == 1 && m.finished[0].met_edge < 0, "response kept across rst");

    // rst_bus ends a write that had started, which is made, and one that had not, which is not
    m.step(59, '{default: '0});
    m.step(60, port_write(RTO_MIN, 32'h0006_0000, 1'b1, 1'b1));
    port_quiet(m, 61, 61);
    port_quiet(m, 62, 64, 1'b0, 1'b1);
    port_quiet(m, 65, 69);
    m.step(70, port_write(RTO_MIN, 32'h0007_0000, 1'b1, 1'b1));
    port_quiet(m, 71, 73, 1'b0, 1'b1);
    check(m.errors.size() == 0 && m.open_count() == 0 && m.finished[1].carried_out && !m.finished[2].carried_out &&
          m.regs.regs[RTO_MIN].value == 32'h0006_0000, "rst_bus ends both writes and only the started one is made");
    m.step(74, port_response(1'b1, 1'b1, MST_RESP_OKAY));
    check(m.errors.size() == 1, "a response after rst_bus ended its access is an error");

    // rst_bus undoes a started DMA write
    m = new();
    m.step(80, port_write(TX_BASE, 32'h0000_1000, 1'b1, 1'b1));
    port_quiet(m, 81, 82);
    port_quiet(m, 83, 84, 1'b0, 1'b1);
    check(m.errors.size() == 0 && m.finished[0].carried_out && m.regs.regs[TX_BASE].value == 32'd0,
          "a DMA write carried out before rst_bus is undone by it");
  endtask

  // MESSAGE-RATE THROTTLE
  // Edges are the testbench's. Reset ends on edge 100, so ticks of 391 cycles fall on 491, 882 and
  // so on, and session s is visited on tick + 1 + s.

  function automatic void throttle_setup(mst_throttle_model m, int s, int burst, int period, longint enable_edge);
    m.reg_write(s, THR_REG_BURST, burst, enable_edge - 20);
    m.reg_write(s, THR_REG_PERIOD, period, enable_edge - 10);
    m.reg_write(s, THR_REG_EN, 1, enable_edge + 1);
  endfunction

  task automatic throttle_rules();
    mst_throttle_model m;

    // last token, return, refill on its visit edge
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 2, 1, 200);
    m.arm(0, 1, 300, 1'b1);
    m.arm(0, 2, 301, 1'b1);
    m.arm(0, 3, 302, 1'b1);
    m.end_order(2, THR_CAUSE_ABORT, 1'b0, 399);
    m.arm(0, 4, 400, 1'b1);
    m.end_order(1, THR_CAUSE_SENT, 1'b1, 448);
    m.arm(0, 5, 491, 1'b1);
    m.arm(0, 6, 492, 1'b1);
    m.advance(1000);
    check(m.result(1) == THR_PASS && m.result(2) == THR_PASS, "two tokens of a burst of 2 are taken");
    check(m.result(3) == THR_THROTTLED, "ARM checked after the last token is taken is throttled");
    check(m.result(4) == THR_PASS, "a token returned on edge e serves the ARM accepted on e");
    check(m.result(5) == THR_THROTTLED, "ARM accepted before the refill edge is throttled");
    check(m.result(6) == THR_PASS, "ARM accepted on the refill edge is accepted");
    check(m.tokens(0, 299) == 2 && m.tokens(0, 302) == 0 && m.tokens(0, 400) == 1 && m.tokens(0, 401) == 0 &&
          m.tokens(0, 492) == 1 && m.tokens(0, 493) == 0, "free count after each edge");
    check(m.early.refills[0] == 2 && m.early.added[0] == 1 && m.early.lost[0] == 1, "visits 1 and 2: first lost at a full bucket");
    check(m.throttled_count(0, 1000) == 2 && m.throttled_count(0, 303) == 1, "throttled counter");
    check(m.errors.size() == 0, "no model errors on ordered events");

    // a refill is lost while the level is at the burst, holds included
    m = new();
    m.reset(100);
    throttle_setup(m, 3, 1, 1, 200);
    m.arm(3, 1, 300, 1'b1);
    m.end_order(1, THR_CAUSE_SENT, 1'b1, 498);
    m.arm(3, 2, 600, 1'b1);
    m.advance(700);
    check(m.tokens(3, 495) == 0 && m.early.lost[3] == 1, "open order holds its token across a refill");
    m.arm(3, 3, 885, 1'b1);
    m.arm(3, 4, 886, 1'b1);
    m.advance(2000);
    check(m.result(2) == THR_THROTTLED && m.result(3) == THR_THROTTLED && m.result(4) == THR_PASS,
          "burst 1: next token on the visit of session 3 after tick 882");

    // period 3: only every third visit refills, and a period write reloads the countdown
    m = new();
    m.reset(100);
    throttle_setup(m, 1, 4, 3, 200);
    m.arm(1, 1, 300, 1'b1);
    m.end_order(1, THR_CAUSE_SENT, 1'b1, 348);
    m.advance(100 + 391 * 3 + 2);
    check(m.tokens(1, 100 + 391 * 2 + 2) == 3 && m.tokens(1, 100 + 391 * 3 + 2) == 4, "refill on the third visit");
    m.reg_write(1, THR_REG_PERIOD, 2, 100 + 391 * 3 + 100);
    m.arm(1, 2, 100 + 391 * 4, 1'b1);
    m.end_order(2, THR_CAUSE_SENT, 1'b1, 100 + 391 * 4 + 48);
    m.advance(100 + 391 * 6);
    check(m.tokens(1, 100 + 391 * 5 + 1) == 3 && m.tokens(1, 100 + 391 * 5 + 2) == 4,
          "period write reloads the countdown: refill on the second visit after it");

    // lowered burst clamps the free count on its edge
    m = new();
    m.reset(100);
    throttle_setup(m, 2, 8, 1000, 200);
    m.arm(2, 1, 300, 1'b1);
    m.arm(2, 2, 301, 1'b1);
    m.reg_write(2, THR_REG_BURST, 3, 401);
    m.advance(420);
    check(m.tokens(2, 399) == 6 && m.tokens(2, 400) == 1, "burst 8 to 3 with two holds leaves 1");
    m.reg_write(2, THR_REG_BURST, 1, 431);
    m.end_order(1, THR_CAUSE_ABORT, 1'b0, 439);
    m.end_order(2, THR_CAUSE_ABORT, 1'b0, 440);
    m.advance(450);
    check(m.tokens(2, 430) == 0 && m.tokens(2, 440) == 0 && m.tokens(2, 441) == 1 && m.early.dropped[2] == 1,
          "a return above a lowered burst is dropped, the last one under it is kept");

    // four returns on one edge, two above a burst lowered from 4 to 2
    m = new();
    m.reset(100);
    throttle_setup(m, 6, 4, 1000, 200);
    for (int i = 0; i < 4; i++) m.arm(6, i, 300 + i, 1'b1);
    m.reg_write(6, THR_REG_BURST, 2, 401);
    for (int i = 0; i < 4; i++) m.end_order(i, THR_CAUSE_ABORT, 1'b0, 419);
    m.advance(450);
    check(m.tokens(6, 419) == 0 && m.tokens(6, 420) == 2 && m.early.dropped[6] == 2, "four returns on one edge under burst 2 keep 2");

    // enabling with unmarked orders open loads the full burst, whose orders return nothing
    m = new();
    m.reset(100);
    m.reg_write(4, THR_REG_BURST, 2, 150);
    m.arm(4, 1, 200, 1'b1);
    m.arm(4, 2, 201, 1'b1);
    m.reg_write(4, THR_REG_EN, 1, 251);
    m.end_order(1, THR_CAUSE_ABORT, 1'b0, 299);
    m.arm(4, 3, 310, 1'b1);
    m.arm(4, 4, 311, 1'b1);
    m.arm(4, 5, 312, 1'b1);
    m.advance(400);
    check(m.result(1) == THR_PASS && m.tokens(4, 250) == 2 && m.tokens(4, 300) == 2, "unmarked order returns nothing");
    check(m.result(3) == THR_PASS && m.result(4) == THR_PASS && m.result(5) == THR_THROTTLED, "burst 2 after the enable");

    // an open loads the free count, and rst clears it
    m = new();
    m.reset(100);
    m.reg_write(5, THR_REG_BURST, 5, 150);
    m.open(5, 200);
    m.reset(300);
    m.advance(400);
    check(m.tokens(5, 200) == 0 && m.tokens(5, 201) == 5 && m.tokens(5, 400) == 0, "open loads, rst clears");

    // THR_TICK_CYCLES applies from the edge of its response
    m = new();
    m.reset(100);
    m.tick_write(130, 64);
    throttle_setup(m, 0, 4, 1, 150);
    m.arm(0, 1, 160, 1'b1);
    m.end_order(1, THR_CAUSE_SENT, 1'b1, 161);
    m.advance(400);
    check(m.tokens(0, 164) == 3 && m.tokens(0, 165) == 4, "tick 64 from edge 131: the count reaches 64 on 164, visit on 165");

    // a write below the count fires the tick on the next edge, and the count restarts there
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1, 150);
    m.arm(0, 1, 250, 1'b1);
    m.end_order(1, THR_CAUSE_SENT, 1'b1, 270);
    m.tick_write(300, 64);
    m.arm(0, 2, 301, 1'b1);
    m.arm(0, 3, 302, 1'b1);
    m.advance(400);
    check(m.tokens(0, 301) == 0 && m.tokens(0, 302) == 1 && m.result(2) == THR_THROTTLED && m.result(3) == THR_PASS,
          "tick 64 written at count 200 on edge 300: tick on 301, visit on 302");
    check(m.early.refill_edges[0].size() == 2 && m.early.refill_edges[0][1] == 366, "next visit 64 edges later");

    // A sent order spends two edges after its decision and an unstarted end returns one edge
    // after it. Session 0 is visited on edge 492.
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_SENT, 1'b1, 490);
    m.advance(600);
    check(m.early.lost[0] == 1 && m.early.added[0] == 0 && m.tokens(0, 492) == 0, "sent order decided on 490 spends on the visit edge");
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_SENT, 1'b1, 489);
    m.arm(0, 2, 492, 1'b1);
    m.advance(600);
    check(m.early.added[0] == 1 && m.result(2) == THR_PASS, "sent order decided on 489 spends on 491, and the visit adds");
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_ABORT, 1'b0, 490);
    m.advance(600);
    check(m.tokens(0, 490) == 0 && m.tokens(0, 491) == 1 && m.early.lost[0] == 1, "unstarted order ended on 490 returns on 491");

    // Ends of a frame on the wire decided on 489. A deadline miss ends on 489 and returns on 490.
    // A short commit ends on 490 and returns on 491, as does a range failure. The token is taken
    // again by the ARM accepted on the return edge, so the visit on 492 finds the bucket full.
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_DEADLINE, 1'b1, 489);
    m.arm(0, 2, 489, 1'b1);
    m.arm(0, 3, 490, 1'b1);
    m.advance(600);
    check(m.tokens(0, 489) == 0 && m.tokens(0, 490) == 1 && m.tokens(0, 491) == 0, "deadline miss on the wire decided on 489 returns on 490");
    check(m.result(2) == THR_THROTTLED && m.result(3) == THR_PASS && m.early.lost[0] == 1,
          "deadline miss on the wire: ARM on 489 refused, ARM on 490 takes the token");
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_COMMIT_SHORT, 1'b1, 489);
    m.arm(0, 2, 490, 1'b1);
    m.arm(0, 3, 491, 1'b1);
    m.advance(600);
    check(m.tokens(0, 490) == 0 && m.tokens(0, 491) == 1 && m.tokens(0, 492) == 0, "short commit on the wire decided on 489 returns on 491");
    check(m.result(2) == THR_THROTTLED && m.result(3) == THR_PASS && m.early.lost[0] == 1,
          "short commit on the wire: ARM on 490 refused, ARM on 491 takes the token");
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_RANGE, 1'b1, 489);
    m.advance(600);
    check(m.tokens(0, 489) == 0 && m.tokens(0, 490) == 1, "range failure on the wire decided on 489 returns on 490");
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_COMMIT_SHORT, 1'b0, 489);
    m.advance(600);
    check(m.tokens(0, 489) == 0 && m.tokens(0, 490) == 1, "short commit before the start decided on 489 returns on 490");

    // A short commit on the edge of a deadline miss ends on the decision edge, as the miss alone
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1000, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_EITHER, 1'b1, 489);
    m.arm(0, 2, 489, 1'b1);
    m.arm(0, 3, 490, 1'b1);
    m.arm(0, 4, 491, 1'b1);
    m.advance(600);
    check(m.result(2) == THR_THROTTLED && m.result(3) == THR_PASS && m.result(4) == THR_THROTTLED,
          "short commit on a deadline miss: return on 490");
    check(m.early.notes.size() == 0, "short commit on a deadline miss is not noted");

    // host credit: while a host segment waits every second refill goes to the credit
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 4, 1, 150);
    m.reg_write(0, THR_REG_HOST, 1, 160);
    for (int i = 0; i < 4; i++) m.arm(0, i, 170 + i, 1'b1);
    for (int i = 0; i < 4; i++) m.end_order(i, THR_CAUSE_SENT, 1'b1, 178 + i);
    m.host_wait(0, 1'b1, 190);
    m.advance(100 + 391 * 4 + 2);
    check(m.early.added[0] == 3 && m.early.to_credit[0] == 1 && m.early.credit[0] == 1 && m.tokens(0, 100 + 391 * 3 + 2) == 2 &&
          m.tokens(0, 100 + 391 * 4 + 1) == 3, "refills with a host segment waiting: F, C, then F while the credit is held");
    m.host_take(0, 100 + 391 * 4 + 10);
    m.host_spend(0, 100 + 391 * 4 + 20);
    m.advance(100 + 391 * 4 + 30);
    check(m.early.credit[0] == 0 && m.tokens(0, 100 + 391 * 4 + 30) == 3 && m.early.host_spent[0] == 1,
          "host segment takes the credit before the free count");

    // A segment queued behind a prepared one waits. Burst 1, a refill every sixth visit (2447 and
    // 4793), H1 and H2 queued early and H1 prepared with the only token. The refill on 2447 comes
    // while H1 is on the wire and goes to F, H2 takes it, and the next refill goes to C because H3
    // waits with the phase bit set.
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 6, 150);
    m.reg_write(0, THR_REG_HOST, 1, 160);
    m.host_wait(0, 1'b1, 300);
    m.host_wait(0, 1'b1, 310);
    m.host_take(0, 2400);
    m.host_wait(0, 1'b0, 2400);
    m.host_spend(0, 2420);
    m.host_take(0, 2450);
    m.host_wait(0, 1'b0, 2450);
    m.host_spend(0, 2480);
    m.host_wait(0, 1'b1, 3047);
    m.arm(0, 1, 4793, 1'b1);
    m.advance(4800);
    check(m.early.refill_edges[0].size() == 2 && m.early.refill_edges[0][0] == 2447 && m.early.refill_edges[0][1] == 4793,
          "period 6: refills on the sixth visits");
    check(m.early.added[0] == 1 && m.early.to_credit[0] == 1 && m.early.credit[0] == 1 && m.result(1) == THR_THROTTLED,
          "refill while H1 is on the wire toggles the phase for H2, so the next goes to C and the ARM is refused");

    // the same with the refill lost while H1 holds the token: H2 waits for the next refill, which
    // goes to C
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 6, 150);
    m.reg_write(0, THR_REG_HOST, 1, 160);
    m.host_wait(0, 1'b1, 300);
    m.host_wait(0, 1'b1, 310);
    m.host_take(0, 2400);
    m.host_wait(0, 1'b0, 2400);
    m.host_spend(0, 2460);
    m.arm(0, 1, 4793, 1'b1);
    m.advance(4800);
    check(m.early.lost[0] == 1 && m.early.to_credit[0] == 1 && m.result(1) == THR_THROTTLED,
          "refill lost while H1 holds the token toggles the phase for H2 behind it");
    check(m.early.notes.size() == 0, "segments behind a prepared one are not noted");

    // an end known only within a window makes the check it straddles undetermined
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1000, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_ABORT, 1'b0, 249, 259);
    m.arm(0, 2, 254, 1'b1);
    m.arm(0, 3, 270, 1'b1);
    m.advance(300);
    check(m.result(2) == THR_UNDETERMINED && m.result(3) == THR_UNDETERMINED, "window around a check, and the check after it");
    m.observe(3, 1'b0);
    m.observe(2, 1'b1);
    check(m.undetermined == 2 && m.mismatches == 0, "undetermined is counted, not matched");
    m.arm(0, 4, 310, 1'b1);
    m.observe(4, 1'b0);
    m.advance(320);
    check(m.mismatches == 1, "a pass where the model throttles is a mismatch");
    m.end_order(9, THR_CAUSE_ABORT, 1'b0, 305);
    check(m.errors.size() == 4, "an event posted behind the horizon is an error");

    // a refusal that the model does not make is a mismatch, and the state then follows the engine
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 2, 1000, 150);
    m.arm(0, 1, 200, 1'b1);
    m.observe(1, 1'b1);
    m.arm(0, 2, 210, 1'b1);
    m.arm(0, 3, 211, 1'b1);
    m.arm(0, 4, 212, 1'b1);
    m.observe(2, 1'b0);
    m.observe(3, 1'b0);
    m.observe(4, 1'b1);
    m.advance(300);
    check(m.mismatches == 1 && m.errors.size() == 1 && m.result(1) == THR_PASS, "a refusal where the model passes is a mismatch");
    check(m.result(2) == THR_PASS && m.result(3) == THR_PASS && m.result(4) == THR_THROTTLED && m.tokens(0, 300) == 0,
          "the state follows the engine after it, so the next ARMs are judged from the refused one's token");

    // a pass on an empty bucket takes the token that the model still owes, so the state meets the
    // engine's again once that token arrives
    m = new();
    m.reset(100);
    throttle_setup(m, 0, 1, 1000, 150);
    m.arm(0, 1, 200, 1'b1);
    m.end_order(1, THR_CAUSE_ABORT, 1'b0, 249);
    m.arm(0, 2, 248, 1'b1);
    m.observe(2, 1'b0);
    m.arm(0, 3, 260, 1'b1);
    m.observe(3, 1'b1);
    m.advance(300);
    check(m.mismatches == 1 && m.result(2) == THR_THROTTLED && m.result(3) == THR_THROTTLED, "a pass on an empty bucket is a mismatch");
    check(m.tokens(0, 249) == -1 && m.tokens(0, 250) == 0 && m.early.holds[0] == 1 && m.early.followed[0] == 1,
          "the model takes the token it owes and meets the engine when the return arrives");
  endtask

  initial begin
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    arithmetic_vectors();
    protocol_vectors();
    congestion_vectors();
    file_vectors();
    template_properties();
    outcome_rules();
    sequence_and_window_vectors();
    register_port_rules();
    throttle_rules();
    if (errors != 0) $fatal(1, "model selftest FAILED: %0d of %0d checks", errors, checks);
    $display("model selftest PASSED: %0d checks", checks);
    $finish;
  end

endmodule
