package mst_model_pkg;

  `include "mst_defs.vh"

  import mst_types_pkg::bytes_t;

  // LATE FIELD AND TEMPLATE LIMITS
  localparam integer FIELDS = 4;
  localparam longint unsigned ASCII_MAGNITUDE_LIMIT = 64'd1000000000000000;  // 10^15

  // ONE'S-COMPLEMENT ARITHMETIC

  function automatic bit [15:0] ones_add(bit [15:0] a, bit [15:0] b);
    bit [16:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[15:0] + {15'd0, s[16]};
  endfunction

  function automatic bit [15:0] rot8(bit [15:0] a);
    return {a[7:0], a[15:8]};
  endfunction

  // RFC 1071 sum of data[start +: len], byte start counted as the high byte of a word
  function automatic bit [15:0] ones_sum(input bytes_t data, input int start, input int len,
                                         input bit [15:0] init = 16'h0000);
    bit [31:0] acc;
    acc = {16'd0, init};
    for (int i = 0; i < len; i += 2) begin
      bit [15:0] word;
      word[15:8] = data[start+i];
      word[7:0]  = (i + 1 < len) ? data[start+i+1] : 8'h00;
      acc += {16'd0, word};
    end
    while (acc[31:16] != 0) acc = {16'd0, acc[15:0]} + {16'd0, acc[31:16]};
    return acc[15:0];
  endfunction

  // Contribution of bytes at payload offset off to a sum whose words start at even offsets.
  function automatic bit [15:0] aligned_sum(input bytes_t data, input int off, input int len);
    bit [15:0] s;
    s = ones_sum(data, off, len);
    return (off % 2 != 0) ? rot8(s) : s;
  endfunction

  // CRC-32 (IEEE 802.3)

  function automatic bit [31:0] crc32(input bytes_t data, input int len);
    bit [31:0] crc;
    crc = 32'hffffffff;
    for (int i = 0; i < len; i++) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hedb88320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // MODULO 2^32 SEQUENCE COMPARISON

  function automatic bit seq_lt(bit [31:0] a, bit [31:0] b);
    bit [31:0] d;
    d = a - b;
    return d[31];
  endfunction

  function automatic bit seq_le(bit [31:0] a, bit [31:0] b);
    return (a == b) || seq_lt(a, b);
  endfunction

  function automatic bit seq_gt(bit [31:0] a, bit [31:0] b);
    return seq_lt(b, a);
  endfunction

  function automatic bit seq_ge(bit [31:0] a, bit [31:0] b);
    return seq_le(b, a);
  endfunction

  // Usable send window min(SND.WND, cwnd) - (SND.NXT - SND.UNA), saturated at zero
  function automatic bit [31:0] usable_window(bit [31:0] snd_wnd, bit [31:0] cwnd,
                                              bit [31:0] snd_nxt, bit [31:0] snd_una);
    bit [31:0] limit, flight;
    limit  = (snd_wnd < cwnd) ? snd_wnd : cwnd;
    flight = snd_nxt - snd_una;
    return (flight >= limit) ? 32'd0 : limit - flight;
  endfunction

  // RFC 6298 ESTIMATOR

  // S = 8 x SRTT and V = 4 x RTTVAR in timer ticks, 31 bits each, every shift truncating.
  // Every rounding of the estimator is in this function.
  typedef struct packed {
    bit        valid;
    bit [30:0] srtt;     // S
    bit [30:0] rttvar;   // V
    bit [31:0] rto;      // ticks
  } rtt_state_t;

  localparam bit [31:0] RTT_SAMPLE_MAX = 32'h0fff_ffff;

  function automatic rtt_state_t rtt_update(rtt_state_t st, bit [31:0] sample, bit [31:0] rto_min,
                                            bit [31:0] rto_max);
    rtt_state_t nx;
    bit [32:0] rto, eight_r, diff;
    bit [31:0] r;
    nx = st;
    r = (sample > RTT_SAMPLE_MAX) ? RTT_SAMPLE_MAX : sample;
    if (!st.valid) begin
      nx.valid  = 1'b1;
      nx.srtt   = 31'(r << 3);
      nx.rttvar = 31'(r << 1);
    end else begin
      eight_r = {1'b0, r} << 3;
      diff = ({2'b0, st.srtt} >= eight_r) ? {2'b0, st.srtt} - eight_r : eight_r - {2'b0, st.srtt};
      nx.rttvar = 31'({2'b0, st.rttvar} - ({2'b0, st.rttvar} >> 2) + (diff >> 3));
      nx.srtt   = 31'({2'b0, st.srtt} - ({2'b0, st.srtt} >> 3) + {1'b0, r});
    end
    rto = ({2'b0, nx.srtt} >> 3) + ((nx.rttvar > 0) ? {2'b0, nx.rttvar} : 33'd1);
    if (rto > {1'b0, rto_max}) rto = {1'b0, rto_max};
    if (rto < {1'b0, rto_min}) rto = {1'b0, rto_min};
    nx.rto = rto[31:0];
    return nx;
  endfunction

  // Retransmission timeout after 'backoff' expiries, backoff saturating at 15
  function automatic bit [31:0] rto_timeout(bit [31:0] base, int backoff, bit [31:0] rto_max);
    bit [47:0] t;
    if (backoff > 15) backoff = 15;
    t = {16'd0, base} << backoff;
    return (t > {16'd0, rto_max}) ? rto_max : t[31:0];
  endfunction

  // Persist interval in ticks before probe k, k = 1 for the first probe after the timer starts.
  // The base is RTO_INIT before the first RTT sample and the RTO after it, limited to RTO_MAX.
  function automatic bit [31:0] persist_interval(bit [31:0] base, int probe, bit [31:0] rto_max);
    bit [31:0] limited = (base > rto_max) ? rto_max : base;
    return rto_timeout(limited, probe - 1, rto_max);
  endfunction

  // DECIMAL AND BINARY PLACEMENT

  // Fixed width ASCII of an integer in units of 10^-scale: a leading '-' when negative
  // (or '+' when plus_sign is set), zero padding, and a point before the last scale digits.
  function automatic bit format_ascii(longint value, int width, int scale, bit plus_sign,
                                      output bytes_t text);
    bit neg;
    longint unsigned mag;
    bytes_t digits;
    int positions;
    text = {};
    neg = value < 0;
    mag = neg ? longint'(-value) : longint'(value);
    if (mag >= ASCII_MAGNITUDE_LIMIT) return 1'b0;
    do begin
      digits.push_front(8'h30 + 8'(mag % 10));
      mag = mag / 10;
    end while (mag != 0);

    // every position but the sign and the point is a digit, with no zero forced before the point
    positions = width - ((neg || plus_sign) ? 1 : 0) - ((scale > 0) ? 1 : 0);
    if (positions < scale || digits.size() > positions) return 1'b0;
    while (digits.size() < positions) digits.push_front(8'h30);
    if (neg) text.push_back(8'h2d);
    else if (plus_sign) text.push_back(8'h2b);
    for (int i = 0; i < positions; i++) begin
      if (scale > 0 && i == positions - scale) text.push_back(8'h2e);
      text.push_back(digits[i]);
    end
    return 1'b1;
  endfunction

  function automatic bytes_t format_binary(bit [63:0] value, int width, bit little_endian);
    bytes_t b;
    for (int i = 0; i < width; i++) begin
      if (little_endian) b.push_back(value[8*i+:8]);
      else b.push_back(value[8*(width-1-i)+:8]);
    end
    return b;
  endfunction

  // TEMPLATES

  typedef struct {
    bit        valid;
    int        offset;        // payload byte of the first character or byte
    bit [1:0]  kind;          // MST_FK_*
    int        width;         // bytes (binary 1, 2, 4, 8) or characters (ASCII)
    int        scale;         // ASCII decimal places
    bit        plus_sign;
    bit [63:0] limit;         // binary: unsigned maximum, ASCII: maximum magnitude
  } field_t;

  class mst_template;
    bytes_t    payload;       // placeholder bytes as loaded by the host
    field_t    field[FIELDS];
    bit        balance_en;
    int        balance_offset;
    bit        fix_en;

    function new();
      foreach (field[i]) field[i].valid = 1'b0;
    endfunction

    function int length();
      return payload.size();
    endfunction

    function int field_count();
      int n = 0;
      foreach (field[i]) if (field[i].valid) n++;
      return n;
    endfunction

    // Magnitude of the two's-complement value against the field's limit
    function bit in_range(int index, bit [63:0] value);
      bit [63:0] magnitude;
      magnitude = value[63] ? -value : value;
      return magnitude <= field[index].limit;
    endfunction

    function bytes_t field_bytes(int index, bit [63:0] value);
      bytes_t b;
      field_t f;
      f = field[index];
      if (f.kind == MST_FK_ASCII) void'(format_ascii(longint'(value), f.width, f.scale, f.plus_sign, b));
      else b = format_binary(value, f.width, f.kind == MST_FK_BIN_LE);
      return b;
    endfunction

    // Placeholder payload after the store's own commit-time edits (FIX BodyLength and CheckSum)
    function bytes_t committed_payload();
      bytes_t p;
      p = payload;
      if (fix_en) begin
        fix_set_body_length(p);
        fix_set_checksum(p);
      end
      return p;
    endfunction

    // Payload as sent, with every present field placed and the trailer or slot completed
    function bytes_t render(bit [63:0] values[FIELDS], bit present[FIELDS]);
      bytes_t base, p, b;
      bit [15:0] slot, delta;
      base = committed_payload();
      p = base;
      foreach (field[i]) begin
        if (!field[i].valid || !present[i]) continue;
        b = field_bytes(i, values[i]);
        foreach (b[k]) p[field[i].offset+k] = b[k];
      end
      if (fix_en) fix_set_checksum(p);
      if (balance_en) begin
        slot = {base[balance_offset], base[balance_offset+1]};
        if (balance_offset % 2 != 0) slot = rot8(slot);
        foreach (field[i]) begin
          if (!field[i].valid || !present[i]) continue;
          delta = ones_add(aligned_sum(base, field[i].offset, field[i].width),
                           ~aligned_sum(p, field[i].offset, field[i].width));
          slot = ones_add(slot, delta);
        end
        if (balance_offset % 2 != 0) slot = rot8(slot);
        p[balance_offset]   = slot[15:8];
        p[balance_offset+1] = slot[7:0];
      end
      return p;
    endfunction
  endclass

  // FIX

  function automatic int fix_find(input bytes_t p, input string tag, input int from);
    for (int i = from; i + tag.len() <= p.size(); i++) begin
      bit hit = 1'b1;
      for (int k = 0; k < tag.len(); k++) if (p[i+k] != tag[k]) hit = 1'b0;
      if (hit) return i;
    end
    return -1;
  endfunction

  // Offset of the "10=" trailer, found as the last SOH followed by "10="
  function automatic int fix_trailer(input bytes_t p);
    for (int i = p.size() - 4; i >= 0; i--)
      if (p[i] == 8'h01 && p[i+1] == "1" && p[i+2] == "0" && p[i+3] == "=") return i + 1;
    return -1;
  endfunction

  function automatic void put_decimal(ref bytes_t p, input int at, input int width, input int value);
    for (int k = width - 1; k >= 0; k--) begin
      p[at+k] = 8'h30 + 8'(value % 10);
      value = value / 10;
    end
  endfunction

  // BodyLength counts from the byte after the SOH that ends tag 9 to the SOH before tag 10,
  // written over the placeholder digits at their own width.
  function automatic void fix_set_body_length(ref bytes_t p);
    int tag9, digits, body_start, trailer, width;
    tag9 = fix_find(p, "\0019=", 0);
    trailer = fix_trailer(p);
    if (tag9 < 0 || trailer < 0) return;
    digits = tag9 + 3;
    width = 0;
    while (p[digits+width] != 8'h01) width++;
    body_start = digits + width + 1;
    put_decimal(p, digits, width, trailer - body_start);
  endfunction

  function automatic bit [7:0] fix_byte_sum(input bytes_t p, input int len);
    bit [7:0] s = 8'd0;
    for (int i = 0; i < len; i++) s += p[i];
    return s;
  endfunction

  function automatic void fix_set_checksum(ref bytes_t p);
    int trailer;
    trailer = fix_trailer(p);
    if (trailer < 0) return;
    put_decimal(p, trailer + 3, 3, int'(fix_byte_sum(p, trailer)));
  endfunction

  // SESSIONS AND FRAMES

  class mst_session_cfg;
    bit [47:0] local_mac = 48'h02_00_00_00_00_01;
    bit [47:0] peer_mac  = 48'h02_00_00_00_00_02;
    bit        vlan_en   = 1'b0;
    bit [15:0] vlan_tci  = 16'h0064;
    bit [31:0] local_ip  = 32'h0a_00_00_01;
    bit [31:0] peer_ip   = 32'h0a_00_00_02;
    bit [15:0] local_port = 16'd40000;
    bit [15:0] peer_port  = 16'd9000;
    bit        ts_on     = 1'b0;       // negotiated
    bit [15:0] mss       = 16'd1460;
    bit [3:0]  wscale    = 4'd0;
    bit [7:0]  ip_tos    = 8'h00;
    bit [7:0]  ip_ttl    = 8'd64;
    bit        ip_df     = 1'b1;
  endclass

  // MSS that a session offers on its SYN or SYN-ACK, 536 for a register value of 0
  function automatic int offered_mss(int register_value);
    return (register_value == 0) ? 536 : register_value;
  endfunction

  typedef struct {
    bit [31:0] seq;
    bit [31:0] ack;
    bit [7:0]  flags;
    bit [15:0] window;
    bit [31:0] tsval;
    bit [31:0] tsecr;
    bit [15:0] ip_id;
  } tcp_fields_t;

  function automatic int eth_header_len(mst_session_cfg cfg);
    return MST_ETH_HDR + (cfg.vlan_en ? MST_VLAN_TAG : 0);
  endfunction

  function automatic int tcp_header_len(mst_session_cfg cfg, bit syn = 1'b0);
    if (syn) return MST_TCP_HDR + (cfg.ts_on ? 20 : 8);
    return MST_TCP_HDR + (cfg.ts_on ? MST_TCP_TS_OPT : 0);
  endfunction

  // Frame byte of payload byte 0
  function automatic int payload_position(mst_session_cfg cfg);
    return eth_header_len(cfg) + MST_IP_HDR + tcp_header_len(cfg);
  endfunction

  function automatic int tcp_checksum_position(mst_session_cfg cfg);
    return eth_header_len(cfg) + MST_IP_HDR + 16;
  endfunction

  function automatic void put16(ref bytes_t f, input bit [15:0] v);
    f.push_back(v[15:8]);
    f.push_back(v[7:0]);
  endfunction

  function automatic void put32(ref bytes_t f, input bit [31:0] v);
    put16(f, v[31:16]);
    put16(f, v[15:0]);
  endfunction

  // SYN options: MSS, NOP, window scale, then NOP, NOP, timestamps when offered
  function automatic bytes_t syn_options(mst_session_cfg cfg, tcp_fields_t h);
    bytes_t o;
    o = '{8'd2, 8'd4};
    put16(o, 16'(offered_mss(cfg.mss)));
    o.push_back(8'd1);
    o.push_back(8'd3);
    o.push_back(8'd3);
    o.push_back({4'd0, cfg.wscale});
    if (cfg.ts_on) begin
      o.push_back(8'd1);
      o.push_back(8'd1);
      o.push_back(8'd8);
      o.push_back(8'd10);
      put32(o, h.tsval);
      put32(o, h.tsecr);
    end
    return o;
  endfunction

  function automatic bytes_t ts_option(tcp_fields_t h);
    bytes_t o;
    o = '{8'd1, 8'd1, 8'd8, 8'd10};
    put32(o, h.tsval);
    put32(o, h.tsecr);
    return o;
  endfunction

  // Ethernet, optional 802.1Q, IPv4 and TCP with both checksums; no padding, no FCS
  function automatic bytes_t build_frame(mst_session_cfg cfg, tcp_fields_t h, input bytes_t payload);
    bytes_t f, opt;
    int ip_start, tcp_start, tcp_len;
    bit [15:0] sum;
    bit syn;

    syn = h.flags[MST_TCP_SYN];
    if (syn) opt = syn_options(cfg, h);
    else if (cfg.ts_on) opt = ts_option(h);

    // ETHERNET
    for (int i = 5; i >= 0; i--) f.push_back(cfg.peer_mac[8*i+:8]);
    for (int i = 5; i >= 0; i--) f.push_back(cfg.local_mac[8*i+:8]);
    if (cfg.vlan_en) begin
      put16(f, MST_ETYPE_VLAN);
      put16(f, cfg.vlan_tci);
    end
    put16(f, MST_ETYPE_IPV4);

    // IPV4
    ip_start = f.size();
    tcp_len = MST_TCP_HDR + opt.size() + payload.size();
    f.push_back(8'h45);
    f.push_back(cfg.ip_tos);
    put16(f, 16'(MST_IP_HDR + tcp_len));
    put16(f, h.ip_id);
    put16(f, cfg.ip_df ? 16'h4000 : 16'h0000);
    f.push_back(cfg.ip_ttl);
    f.push_back(MST_IPPROTO_TCP);
    put16(f, 16'h0000);
    put32(f, cfg.local_ip);
    put32(f, cfg.peer_ip);
    sum = ~ones_sum(f, ip_start, MST_IP_HDR);
    f[ip_start+10] = sum[15:8];
    f[ip_start+11] = sum[7:0];

    // TCP
    tcp_start = f.size();
    put16(f, cfg.local_port);
    put16(f, cfg.peer_port);
    put32(f, h.seq);
    put32(f, h.ack);
    f.push_back(8'((MST_TCP_HDR + opt.size()) / 4) << 4);
    f.push_back(h.flags);
    put16(f, h.window);
    put16(f, 16'h0000);
    put16(f, 16'h0000);
    foreach (opt[i]) f.push_back(opt[i]);
    foreach (payload[i]) f.push_back(payload[i]);
    sum = tcp_checksum(f, ip_start, tcp_start, tcp_len);
    f[tcp_start+16] = sum[15:8];
    f[tcp_start+17] = sum[7:0];
    return f;
  endfunction

  function automatic bit [15:0] pseudo_sum(input bytes_t f, input int ip_start, input int tcp_len);
    bit [15:0] s;
    s = ones_sum(f, ip_start + 12, 8);
    s = ones_add(s, 16'(MST_IPPROTO_TCP));
    return ones_add(s, 16'(tcp_len));
  endfunction

  // Checksum field value for a TCP segment whose own checksum field may hold anything
  function automatic bit [15:0] tcp_checksum(input bytes_t f, input int ip_start,
                                             input int tcp_start, input int tcp_len);
    bytes_t seg;
    for (int i = 0; i < tcp_len; i++) seg.push_back(f[tcp_start+i]);
    seg[16] = 8'h00;
    seg[17] = 8'h00;
    return ~ones_sum(seg, 0, tcp_len, pseudo_sum(f, ip_start, tcp_len));
  endfunction

  // Padding to the minimum frame and the FCS, as the MAC sends them
  function automatic bytes_t wire_frame(input bytes_t f);
    bytes_t w;
    bit [31:0] fcs;
    w = f;
    while (w.size() < MST_MIN_FRAME) w.push_back(8'h00);
    fcs = crc32(w, w.size());
    for (int i = 0; i < 4; i++) w.push_back(fcs[8*i+:8]);
    return w;
  endfunction

  // RESET FOR A SEGMENT THAT NO SESSION TAKES (RFC 9293 section 3.10.7.1)

  typedef struct {
    bit        send;
    bit [31:0] seq;
    bit [31:0] ack;
    bit [7:0]  flags;
  } rst_reply_t;

  function automatic rst_reply_t unmatched_reply(tcp_fields_t h, int payload_len);
    rst_reply_t r;
    r.send = !h.flags[MST_TCP_RST];
    if (h.flags[MST_TCP_ACK]) begin
      r.seq = h.ack;
      r.ack = 32'd0;
      r.flags = 8'h04;
    end else begin
      r.seq = 32'd0;
      r.ack = h.seq + 32'(payload_len) + {31'd0, h.flags[MST_TCP_SYN]} + {31'd0, h.flags[MST_TCP_FIN]};
      r.flags = 8'h14;
    end
    return r;
  endfunction

  // RECEIVE MAC OUTCOME

  typedef enum int {RX_MAC_RUNT, RX_MAC_BAD, RX_MAC_PARSED} rx_mac_outcome_t;

  // Length counts every byte from the SFD to the terminate, FCS and error characters included. The
  // runt limit of 56 bytes is applied to the frame as the MAC passes it on, without its FCS.
  function automatic rx_mac_outcome_t rx_mac_outcome(int length, bit error_character, bit fcs_ok);
    if (length - 4 <= 56) return RX_MAC_RUNT;
    if (error_character || !fcs_ok || length < 64 || length > 1522) return RX_MAC_BAD;
    return RX_MAC_PARSED;
  endfunction

  // CHALLENGE ACK AND RESET REPLY LIMITS

  // At most 'limit' grants in each window of 'interval' timer ticks. Windows are counted from reset
  // and restart on ticks that are multiples of the interval, and a request on the tick of a restart
  // belongs to the new window. Requests come in tick order.
  class mst_reply_limiter;
    longint unsigned limit;
    longint unsigned interval;
    longint          window_start;
    longint unsigned used;
    int              granted;
    int              refused;

    function new(longint unsigned limit, longint unsigned interval);
      this.limit = limit;
      this.interval = interval;
      window_start = 0;
      used = 0;
    endfunction

    // New settings, with the window in progress ending on tick 'restart'
    function void set(longint unsigned limit, longint unsigned interval, longint restart);
      this.limit = limit;
      this.interval = interval;
      window_start = restart;
      used = 0;
    endfunction

    function bit request(longint tick);
      longint unsigned step;
      step = (interval <= 1) ? 1 : interval;
      if (tick >= window_start + longint'(step)) begin
        window_start += longint'(step) * ((tick - window_start) / longint'(step));
        used = 0;
      end
      if (used < limit) begin
        used++;
        granted++;
        return 1'b1;
      end
      refused++;
      return 1'b0;
    endfunction
  endclass

  // INITIAL SEQUENCE NUMBERS

  function automatic bit [63:0] rotate_left(bit [63:0] x, int b);
    return (x << b) | (x >> (64 - b));
  endfunction

  function automatic void sip_round(ref bit [63:0] v0, ref bit [63:0] v1, ref bit [63:0] v2, ref bit [63:0] v3);
    v0 += v1;
    v2 += v3;
    v1 = rotate_left(v1, 13);
    v3 = rotate_left(v3, 16);
    v1 ^= v0;
    v3 ^= v2;
    v0 = rotate_left(v0, 32);
    v2 += v1;
    v0 += v3;
    v1 = rotate_left(v1, 17);
    v3 = rotate_left(v3, 21);
    v1 ^= v2;
    v3 ^= v0;
    v2 = rotate_left(v2, 32);
  endfunction

  // SipHash-2-4 with key byte i in bits 8i+7:8i. Message words are read least significant byte
  // first, and the last word carries the message length in its top byte.
  function automatic bit [63:0] siphash24(bit [127:0] key, input bytes_t message);
    bit [63:0] k0, k1, v0, v1, v2, v3, m;
    int blocks;
    k0 = key[63:0];
    k1 = key[127:64];
    v0 = k0 ^ 64'h736f6d6570736575;
    v1 = k1 ^ 64'h646f72616e646f6d;
    v2 = k0 ^ 64'h6c7967656e657261;
    v3 = k1 ^ 64'h7465646279746573;
    blocks = message.size() / 8;

    // COMPRESSION
    for (int w = 0; w <= blocks; w++) begin
      m = 64'd0;
      if (w < blocks) for (int i = 0; i < 8; i++) m[8*i+:8] = message[8*w+i];
      else begin
        for (int i = 0; 8 * w + i < message.size(); i++) m[8*i+:8] = message[8*w+i];
        m[63:56] = 8'(message.size());
      end
      v3 ^= m;
      repeat (2) sip_round(v0, v1, v2, v3);
      v0 ^= m;
    end

    // FINALIZATION
    v2 ^= 64'hff;
    repeat (4) sip_round(v0, v1, v2, v3);
    return v0 ^ v1 ^ v2 ^ v3;
  endfunction

  // F of RFC 6528 over local IP, local port, peer IP and peer port, most significant byte first.
  // The key is {ISS_KEY3, ISS_KEY2, ISS_KEY1, ISS_KEY0}.
  function automatic bit [31:0] iss_offset(bit [127:0] key, bit [31:0] local_ip, bit [15:0] local_port,
                                           bit [31:0] peer_ip, bit [15:0] peer_port);
    bytes_t m;
    bit [63:0] h;
    put32(m, local_ip);
    put16(m, local_port);
    put32(m, peer_ip);
    put16(m, peer_port);
    h = siphash24(key, m);
    return h[31:0];
  endfunction

  // M of RFC 6528: one step every four timer ticks since rst fell
  function automatic bit [31:0] iss_clock(longint unsigned ticks);
    return 32'(ticks / 4);
  endfunction

  // RECEIVE WINDOW

  // Receiver silly-window avoidance of one session. R is RCV.NXT plus the space the quota leaves,
  // and R.adv the right edge that the last window sent showed the peer.
  class mst_rx_window;
    int        quota;
    int        scale;       // receive scale, 0 unless both sides offered window scaling
    int        mss;         // the session's offered MSS, 536 for a register value of 0
    bit [31:0] base;        // IRS + 1
    longint    credited;    // bytes the host has returned since the open
    bit [31:0] right_adv;

    function new(int quota, int scale, int offered_mss);
      this.quota = quota;
      this.scale = scale;
      this.mss = (offered_mss == 0) ? 536 : offered_mss;
    endfunction

    function int threshold();
      return (quota / 2 < mss) ? quota / 2 : mss;
    endfunction

    // Bytes received but not returned, so R does not move when data arrives
    function bit [31:0] right_edge();
      return base + 32'(quota) + 32'(credited);
    endfunction

    function int available(bit [31:0] rcv_nxt);
      bit [31:0] span;
      span = right_edge() - rcv_nxt;
      return int'(span);
    endfunction

    // Window field of a SYN or SYN-ACK, whose RCV.NXT is IRS + 1, or 0 before the peer's SYN
    function bit [15:0] syn_window(bit [31:0] rcv_nxt);
      int w;
      w = available(rcv_nxt);
      if (w > 65535) w = 65535;
      right_adv = rcv_nxt + 32'(w);
      return 16'(w);
    endfunction

    function bit update_due();
      bit [31:0] gain;
      gain = right_edge() - right_adv;
      return $signed(gain) >= threshold();
    endfunction

    // Window field of an ACK with this RCV.NXT; records the edge it shows
    function bit [15:0] ack_window(bit [31:0] rcv_nxt);
      bit [31:0] edge_chosen, span;
      longint w;
      edge_chosen = update_due() ? right_edge() : right_adv;
      span = edge_chosen - rcv_nxt;
      w = longint'(span) >>> scale;
      if (w > 65535) w = 65535;
      right_adv = rcv_nxt + (32'(w) << scale);
      return 16'(w);
    endfunction

    function void credit(int bytes);
      credited += bytes;
    endfunction
  endclass

  // DATA ON A SYN

  // Payload bytes of a SYN that the engine takes: a SYN-ACK in SYN-SENT as in ESTABLISHED, trimmed to
  // the window it advertised, and nothing of a SYN without ACK
  function automatic int syn_payload_taken(bit with_ack, int payload_len, int window);
    if (!with_ack) return 0;
    return (payload_len < window) ? payload_len : window;
  endfunction

  // SEND MSS OF HOST SEGMENTS

  // Smaller of the announced (536 when none) and offered (536 for 0) MSS, at most 1,460, less the
  // timestamp option when negotiated
  function automatic int effective_send_mss(int announced, int offered, bit timestamps);
    int mss;
    if (announced <= 0) announced = 536;
    if (offered == 0) offered = 536;
    mss = (announced < offered) ? announced : offered;
    if (mss > 1460) mss = 1460;
    mss -= timestamps ? 12 : 0;
    return (mss < 0) ? 0 : mss;
  endfunction

  // CONGESTION WINDOW
  // SMSS of RFC 5681 is the effective send MSS, the largest segment that the session sends.

  // Initial window of RFC 5681 section 3.1
  function automatic int initial_window(int smss);
    if (smss > 2190) return 2 * smss;
    if (smss > 1095) return 3 * smss;
    return 4 * smss;
  endfunction

  // ssthresh after a timeout or the third duplicate ACK
  function automatic longint loss_ssthresh(longint flight, int smss);
    return (flight / 2 > 2 * smss) ? flight / 2 : 2 * longint'(smss);
  endfunction

  // cwnd of one session, exact where the specification fixes it and bounded where RFC 5681 leaves
  // the growth open
  class mst_cwnd_model;
    int     smss;
    longint low;
    longint high;
    longint ssthresh;
    int     dup_acks;

    function new(int smss);
      this.smss = smss;
      low = initial_window(smss);
      high = low;
      ssthresh = 64'hffff_ffff;
      dup_acks = 0;
    endfunction

    function bit holds(longint cwnd);
      return cwnd >= low && cwnd <= high;
    endfunction

    // The loss window is one full-sized segment
    function void timeout(longint flight);
      ssthresh = loss_ssthresh(flight, smss);
      low = smss;
      high = smss;
      dup_acks = 0;
    endfunction

    function void duplicate_ack(longint flight);
      dup_acks++;
      if (dup_acks == 3) begin
        ssthresh = loss_ssthresh(flight, smss);
        low = ssthresh + 3 * smss;
        high = low;
      end else if (dup_acks > 3) begin
        low += smss;
        high += smss;
      end
    endfunction

    // An ACK of new data ends fast recovery at ssthresh. Otherwise cwnd may grow by at most one
    // SMSS (RFC 5681 section 3.1), and the specification fixes no more.
    function void new_ack();
      if (dup_acks >= 3) begin
        low = ssthresh;
        high = ssthresh;
      end else high += smss;
      dup_acks = 0;
    endfunction
  endclass

  // PARSED FRAMES

  typedef struct {
    bit          ok;          // IPv4 and TCP
    bit          vlan;
    bit [15:0]   vlan_tci;
    int          ip_start;
    int          tcp_start;
    int          payload_start;
    int          payload_len;
    bit [31:0]   src_ip;
    bit [31:0]   dst_ip;
    bit [15:0]   src_port;
    bit [15:0]   dst_port;
    bit          ts_present;
    bit          ip_sum_ok;
    bit          tcp_sum_ok;
    tcp_fields_t h;
  } parsed_t;

  function automatic parsed_t parse_frame(input bytes_t f);
    parsed_t r;
    int e, ihl, doff, total, tcp_len, o;
    r.ok = 1'b0;
    if (f.size() < 14) return r;
    e = 12;
    r.vlan = {f[12], f[13]} == MST_ETYPE_VLAN;
    if (r.vlan) begin
      r.vlan_tci = {f[14], f[15]};
      e = 16;
    end
    if ({f[e], f[e+1]} != MST_ETYPE_IPV4) return r;
    r.ip_start = e + 2;
    if (f.size() < r.ip_start + 20) return r;
    ihl = 4 * f[r.ip_start][3:0];
    total = {f[r.ip_start+2], f[r.ip_start+3]};
    if (f[r.ip_start+9] != MST_IPPROTO_TCP || total > f.size() - r.ip_start) return r;
    r.ip_sum_ok = ones_sum(f, r.ip_start, ihl) == 16'hffff;
    r.h.ip_id = {f[r.ip_start+4], f[r.ip_start+5]};
    r.src_ip = {f[r.ip_start+12], f[r.ip_start+13], f[r.ip_start+14], f[r.ip_start+15]};
    r.dst_ip = {f[r.ip_start+16], f[r.ip_start+17], f[r.ip_start+18], f[r.ip_start+19]};
    r.tcp_start = r.ip_start + ihl;
    tcp_len = total - ihl;
    o = r.tcp_start;
    r.src_port = {f[o], f[o+1]};
    r.dst_port = {f[o+2], f[o+3]};
    r.h.seq = {f[o+4], f[o+5], f[o+6], f[o+7]};
    r.h.ack = {f[o+8], f[o+9], f[o+10], f[o+11]};
    doff = 4 * f[o+12][7:4];
    r.h.flags = f[o+13];
    r.h.window = {f[o+14], f[o+15]};
    r.tcp_sum_ok = tcp_checksum(f, r.ip_start, r.tcp_start, tcp_len) == {f[o+16], f[o+17]};
    r.payload_start = o + doff;
    r.payload_len = tcp_len - doff;
    r.ts_present = 1'b0;
    r.h.tsval = 0;
    r.h.tsecr = 0;
    for (int i = o + 20; i < o + doff;) begin
      if (f[i] == 0) break;
      if (f[i] == 1) begin
        i++;
        continue;
      end
      if (f[i] == 8 && f[i+1] == 10) begin
        r.ts_present = 1'b1;
        r.h.tsval = {f[i+2], f[i+3], f[i+4], f[i+5]};
        r.h.tsecr = {f[i+6], f[i+7], f[i+8], f[i+9]};
      end
      i += (f[i+1] < 2) ? 2 : int'(f[i+1]);
    end
    r.ok = 1'b1;
    return r;
  endfunction

  // WIRE POSITIONS AND DEADLINES

  // Edge on which frame byte b leaves, counted from the edge of the start word
  function automatic int byte_leave_offset(int frame_byte, bit lane4);
    return 1 + (frame_byte + (lane4 ? 4 : 0)) / 8;
  endfunction

  // Edges before a word leaves on which a field must be accepted: for the field's own word,
  // and for the TCP checksum word of a template without a slot
  localparam integer BIN_LEAD        = 2;
  localparam integer ASCII_LEAD      = 6;
  localparam integer CSUM_BIN_LEAD   = 4;
  localparam integer CSUM_ASCII_LEAD = 8;
  localparam integer FIX_EXTRA       = 1;

  // Last edge, relative to the start word, on which a field may be accepted
  function automatic int field_deadline(mst_session_cfg cfg, mst_template t, int index, bit lane4);
    int lead, own, csum;
    lead = (t.field[index].kind == MST_FK_ASCII) ? ASCII_LEAD : BIN_LEAD;
    own = byte_leave_offset(payload_position(cfg) + t.field[index].offset, lane4) - lead;
    if (t.balance_en) return own;
    csum = byte_leave_offset(tcp_checksum_position(cfg), lane4) - (t.fix_en ? FIX_EXTRA : 0) -
           ((t.field[index].kind == MST_FK_ASCII) ? CSUM_ASCII_LEAD : CSUM_BIN_LEAD);
    return (csum < own) ? csum : own;
  endfunction

  // Data words of the frame before padding and FCS
  function automatic int data_words(mst_session_cfg cfg, int payload_len, bit lane4);
    return (payload_position(cfg) + payload_len + (lane4 ? 4 : 0) + 7) / 8;
  endfunction

  // Last edge, relative to the start word, on which a commit keeps the frame
  function automatic int commit_deadline(mst_session_cfg cfg, int payload_len, bit lane4);
    return data_words(cfg, payload_len, lane4) - 1;
  endfunction

  // ORDERS

  typedef enum int {BEAT_ARM, BEAT_FIELD, BEAT_CTRL} beat_kind_t;

  // One order as seen at the strategy port and on the wire, edges as absolute cycle numbers
  class mst_order;
    int        tag;
    int        session;
    int        tmpl;
    bit        speculative;
    longint    arm_edge;
    bit [63:0] value[FIELDS];
    bit        present[FIELDS];
    longint    field_edge[FIELDS];
    bit        range_bad[FIELDS];
    longint    commit_edge = -1;
    longint    abort_edge  = -1;
    longint    reset_edge  = -1;   // session reset while the order was open
    longint    start_edge  = -1;   // start word left, -1 while not started
    longint    end_edge    = -1;   // terminate word left
    bit        lane4;
    longint    planned_start = -1; // start word edge of an order that ended at its start decision
    bit        planned_lane4;
    bit [31:0] seq;
    bit [15:0] order_id;
    int        arm_serial = -1;    // ARMs counted over the whole run, never reset

    function new();
      foreach (present[i]) begin
        present[i] = 1'b0;
        range_bad[i] = 1'b0;
        field_edge[i] = -1;
      end
    endfunction
  endclass

  // Outcome of an order from its edges. Every candidate end is an (edge, rank) pair and the
  // earliest wins. On one edge a strategy abort or session reset outranks a range failure, which
  // outranks a miss, which outranks the good decision.
  function automatic bit [3:0] order_outcome(mst_session_cfg cfg, mst_template t, mst_order o,
                                             output longint final_edge);
    longint best_edge, decide, deadline, start;
    int best_rank;
    bit [3:0] best_code;
    bit all_fields, lane4;

    best_edge = -1;
    best_rank = 4;
    best_code = MST_ST_SENT;

    if (o.abort_edge >= 0) offer(best_edge, best_rank, best_code, o.abort_edge, 0, MST_ST_ABORTED);
    if (o.reset_edge >= 0) offer(best_edge, best_rank, best_code, o.reset_edge, 0, MST_ST_SESS_RESET);
    foreach (o.range_bad[i])
      if (o.present[i] && o.range_bad[i]) offer(best_edge, best_rank, best_code, o.field_edge[i] + 1, 1, MST_ST_RANGE);

    // Commit with a field missing
    if (o.commit_edge >= 0) begin
      all_fields = 1'b1;
      foreach (t.field[i])
        if (t.field[i].valid && (!o.present[i] || o.field_edge[i] > o.commit_edge)) all_fields = 1'b0;
      if (!all_fields) offer(best_edge, best_rank, best_code, o.commit_edge, 2, MST_ST_LATE_MISS);
    end

    // Deadlines fixed at the start, or at the start decision of an order that never left
    start = (o.start_edge >= 0) ? o.start_edge : o.planned_start;
    lane4 = (o.start_edge >= 0) ? o.lane4 : o.planned_lane4;
    if (start >= 0) begin
      foreach (t.field[i]) begin
        if (!t.field[i].valid) continue;
        deadline = start + field_deadline(cfg, t, i, lane4);
        if (!o.present[i] || o.field_edge[i] > deadline)
          offer(best_edge, best_rank, best_code, deadline + 1, 2, MST_ST_LATE_MISS);
      end
      decide = start + commit_deadline(cfg, t.length(), lane4);
      if (o.commit_edge < 0 || o.commit_edge > decide)
        offer(best_edge, best_rank, best_code, decide + 1, 2, MST_ST_LATE_MISS);
      else offer(best_edge, best_rank, best_code, decide, 3, MST_ST_SENT);
    end
    final_edge = best_edge;
    return best_code;
  endfunction

  // An order whose field deadline passed before its start word could leave on edge t ends on its
  // start decision edge t - 1 and sends nothing. The start edge is not seen on the wire then, so
  // this finds the latest start edge and lane, no later than the status edge, that end the order
  // before its start with the given code. The order keeps them when one is found. A speculative
  // start word leaves no earlier than three edges after the ARM, a conservative one after the commit.
  function automatic bit ended_before_start(mst_session_cfg cfg, mst_template t, mst_order o,
                                            longint status_edge, bit [3:0] code);
    longint final_edge, earliest;
    o.start_edge = -1;
    o.planned_start = -1;
    if (o.speculative) earliest = o.arm_edge + 3;
    else if (o.commit_edge >= 0) earliest = o.commit_edge + 1;
    else return 1'b0;
    for (longint start = status_edge; start >= earliest; start--)
      for (int lane = 0; lane < 2; lane++) begin
        o.planned_start = start;
        o.planned_lane4 = lane[0];
        if (order_outcome(cfg, t, o, final_edge) == code && final_edge < start) return 1'b1;
      end
    o.planned_start = -1;
    return 1'b0;
  endfunction

  function automatic void offer(ref longint best_edge, ref int best_rank, ref bit [3:0] best_code,
                                input longint at_edge, input int rank, input bit [3:0] code);
    if (best_edge < 0 || at_edge < best_edge || (at_edge == best_edge && rank < best_rank)) begin
      best_edge = at_edge;
      best_rank = rank;
      best_code = code;
    end
  endfunction

  // Order frame with the header fields that the wire carried
  function automatic bytes_t order_frame(mst_session_cfg cfg, mst_template t, mst_order o, tcp_fields_t h);
    bytes_t p;
    p = t.render(o.value, o.present);
    h.seq = o.seq;
    return build_frame(cfg, h, p);
  endfunction

  // HOST RING RECORDS

  localparam int        TX_DESCRIPTOR_BYTES = 16;
  localparam int        RX_ENTRY_BYTES      = 2048;
  localparam int        RX_HEADER_BYTES     = 16;
  localparam int        EVENT_RECORD_BYTES  = 32;
  localparam bit [7:0]  EVENT_STATE_CHANGE  = 8'd1;
  localparam bit [7:0]  EVENT_TX_DONE       = 8'd2;
  localparam bit [7:0]  EVENT_ORDER         = 8'd3;

  // Bytes a record type defines; the rest of the 32 are not compared
  typedef struct {
    bit [7:0]  kind;
    bit [7:0]  session;
    bit [7:0]  status;      // new state, completion status or final order status
    bit [7:0]  tmpl;
    bit [15:0] index;       // order id or transmit ring index
    bit [63:0] arm_time;
    bit [63:0] first_time;
    bit [63:0] last_time;
  } event_record_t;

  function automatic void put_le(ref bytes_t b, input bit [63:0] v, input int bytes);
    for (int i = 0; i < bytes; i++) b.push_back(v[8*i+:8]);
  endfunction

  function automatic bytes_t tx_descriptor(bit [63:0] address, int length, int session, bit [7:0] flags);
    bytes_t b;
    put_le(b, address, 8);
    put_le(b, 64'(length), 2);
    b.push_back(8'(session));
    b.push_back(flags);
    put_le(b, 64'd0, 4);
    return b;
  endfunction

  localparam bit [7:0]  RX_FLAG_WRITE_ERROR = 8'h01;

  function automatic bytes_t rx_entry_header(int length, int session, bit [31:0] seq, bit [7:0] flags = 8'h00);
    bytes_t b;
    put_le(b, 64'(length), 2);
    b.push_back(8'(session));
    b.push_back(flags);
    put_le(b, {32'd0, seq}, 4);
    return b;
  endfunction

  // Order record of an order that ended with code; edges become cycle counts by time_base,
  // the last edge on which rst is high. An order that never started has both wire times 0.
  function automatic event_record_t order_record(mst_order o, bit [3:0] code, longint time_base);
    event_record_t r;
    r.kind = EVENT_ORDER;
    r.session = 8'(o.session);
    r.status = {4'd0, code};
    r.tmpl = 8'(o.tmpl);
    r.index = o.order_id;
    r.arm_time = 64'(o.arm_edge - time_base);
    r.first_time = (o.start_edge >= 0) ? 64'(o.start_edge - time_base) : 64'd0;
    r.last_time = (o.start_edge >= 0 && o.end_edge >= 0) ? 64'(o.end_edge - time_base) : 64'd0;
    return r;
  endfunction

  function automatic event_record_t state_record(int session, bit [3:0] state);
    event_record_t r;
    r = '{default: 0};
    r.kind = EVENT_STATE_CHANGE;
    r.session = 8'(session);
    r.status = {4'd0, state};
    return r;
  endfunction

  function automatic event_record_t tx_done_record(int session, bit [15:0] index, bit [7:0] status);
    event_record_t r;
    r = '{default: 0};
    r.kind = EVENT_TX_DONE;
    r.session = 8'(session);
    r.status = status;
    r.index = index;
    return r;
  endfunction

  function automatic event_record_t parse_event_record(input bytes_t b);
    event_record_t r;
    r.kind = b[0];
    r.session = b[1];
    r.status = b[2];
    r.tmpl = b[3];
    r.index = {b[5], b[4]};
    for (int i = 0; i < 8; i++) begin
      r.arm_time[8*i+:8] = b[8+i];
      r.first_time[8*i+:8] = b[16+i];
      r.last_time[8*i+:8] = b[24+i];
    end
    return r;
  endfunction

  // Differences in the bytes the record's type defines, empty when they agree
  function automatic string event_record_diff(event_record_t want, event_record_t got, bit check_status = 1'b1);
    string d;
    d = "";
    if (got.kind != want.kind) return $sformatf("type %0d, expected %0d", got.kind, want.kind);
    if (got.session != want.session) d = {d, $sformatf(" session %0d/%0d", got.session, want.session)};
    if (check_status && got.status != want.status) d = {d, $sformatf(" status %0d/%0d", got.status, want.status)};
    if (want.kind == EVENT_TX_DONE && got.index != want.index) d = {d, $sformatf(" ring index %0d/%0d", got.index, want.index)};
    if (want.kind == EVENT_ORDER) begin
      if (got.tmpl != want.tmpl) d = {d, $sformatf(" template %0d/%0d", got.tmpl, want.tmpl)};
      if (got.index != want.index) d = {d, $sformatf(" order id %0d/%0d", got.index, want.index)};
      if (got.arm_time != want.arm_time) d = {d, $sformatf(" arm time %0d/%0d", got.arm_time, want.arm_time)};
      if (got.first_time != want.first_time) d = {d, $sformatf(" first-word time %0d/%0d", got.first_time, want.first_time)};
      if (got.last_time != want.last_time) d = {d, $sformatf(" last-word time %0d/%0d", got.last_time, want.last_time)};
    end
    return d;
  endfunction

  // INSTRUMENTATION

  localparam integer COUNTERS        = 6;
  localparam integer CNT_ARMS        = 0;
  localparam integer CNT_COMMITS     = 1;
  localparam integer CNT_ABORTS      = 2;
  localparam integer CNT_LATE_MISSES = 3;
  localparam integer CNT_RETRANSMITS = 4;
  localparam integer CNT_THROTTLED   = 5;

  localparam bit [3:0] TRC_ARM        = 4'd0;
  localparam bit [3:0] TRC_COMMIT     = 4'd1;
  localparam bit [3:0] TRC_ABORT      = 4'd2;
  localparam bit [3:0] TRC_LATE_MISS  = 4'd3;
  localparam bit [3:0] TRC_SENT       = 4'd4;
  localparam bit [3:0] TRC_REJECT     = 4'd5;
  localparam bit [3:0] TRC_FIRST_WORD = 4'd6;
  localparam bit [3:0] TRC_LAST_WORD  = 4'd7;
  localparam bit [3:0] TRC_RETRANSMIT = 4'd8;
  localparam integer   TRACE_DEPTH    = 4096;

  // One trace event. Wire events carry the exact edge. An order event is stamped some edges after its
  // beat or decision, and a retransmission at an edge the specification leaves open, so those give
  // the edge of the beat, the decision or the frame's start, and the span after it that is accepted.
  typedef struct {
    longint    at;
    bit        exact;
    int        span;
    bit [3:0]  kind;
    bit [1:0]  tag;
    bit [5:0]  session;
    bit [15:0] order_id;
    bit [3:0]  status;
    bit [31:0] data;
    bit        order_fields;   // tag, order id and status are given for this kind
  } trace_event_t;

  typedef struct {
    int        pre;
    bit [4:0]  enable;         // mask, first-word latency, last-word latency, sequence, session
    bit [15:0] mask;
    bit [5:0]  session;
    bit [31:0] first_limit;
    bit [31:0] last_limit;
    bit [3:0]  seq_a;
    bit [3:0]  seq_b;
    bit [31:0] window;
  } trace_cfg_t;

  // Order record of the event ring
  typedef struct {
    bit [5:0]  session;
    bit [2:0]  tmpl;
    bit [3:0]  status;
    longint    arm_ts;
    longint    first_ts;
    longint    last_ts;
  } order_record_t;

  function automatic bit [3:0] final_event_kind(bit [3:0] code);
    if (code == MST_ST_SENT) return TRC_SENT;
    if (code == MST_ST_LATE_MISS) return TRC_LATE_MISS;
    return TRC_ABORT;
  endfunction

  // Counter that an order's end increments. RANGE and SESSION_RESET end an order with an abort.
  function automatic int final_counter(bit [3:0] code);
    if (code == MST_ST_SENT) return -1;
    if (code == MST_ST_LATE_MISS) return CNT_LATE_MISSES;
    return CNT_ABORTS;
  endfunction

  // Saturating latency of a wire event from the arm
  function automatic bit [31:0] latency32(longint from_edge, longint to_edge);
    longint d;
    d = to_edge - from_edge;
    return (d > 64'hffff_ffff) ? 32'hffff_ffff : 32'(d);
  endfunction

  // Whether an entry, recorded after the restart, meets the trigger. last_a is the time of the
  // latest earlier entry of type A, or -1.
  function automatic bit trace_fires(trace_cfg_t c, trace_event_t e, longint last_a);
    bit hit;
    hit = (c.enable[0] && c.mask[e.kind]) ||
          (c.enable[1] && e.kind == TRC_FIRST_WORD && e.data > c.first_limit) ||
          (c.enable[2] && e.kind == TRC_LAST_WORD && e.data > c.last_limit) ||
          (c.enable[3] && e.kind == c.seq_b && last_a >= 0 && e.at - last_a <= longint'(c.window));
    if (c.enable[4] && e.session != c.session) return 1'b0;
    return (c.enable[3:0] != 0) ? hit : c.enable[4];
  endfunction

  // Counters, order records and trace events of one run, in cycle-counter time (edge number minus
  // the last edge on which rst is high)
  class mst_instr_model;
    longint        counters[64][COUNTERS];
    trace_event_t  events[$];
    order_record_t records[int];
    longint        origin;

    function void clear_counters();
      foreach (counters[s, i]) counters[s][i] = 0;
    endfunction

    function longint stamp(longint at_edge);
      return at_edge - origin;
    endfunction

    int            span = 16;   // edges after an order event in which its entry may be stamped

    function void add_event(longint at_edge, bit exact, bit [3:0] kind, int tag, int session, bit [15:0] order_id,
                            bit [3:0] status, bit [31:0] data, bit order_fields = 1'b1, int extra_span = 0);
      trace_event_t e;
      e.at = stamp(at_edge);
      e.exact = exact;
      e.span = exact ? 0 : span + extra_span;
      e.kind = kind;
      e.tag = 2'(tag);
      e.session = 6'(session);
      e.order_id = order_id;
      e.status = status;
      e.data = data;
      e.order_fields = order_fields;
      events.push_back(e);
    endfunction

    function void arm(mst_order o);
      counters[o.session][CNT_ARMS]++;
      add_event(o.arm_edge, 1'b0, TRC_ARM, o.tag, o.session, o.order_id, 4'd0, 32'd0);
    endfunction

    function void commit(mst_order o, longint at_edge);
      counters[o.session][CNT_COMMITS]++;
      add_event(at_edge, 1'b0, TRC_COMMIT, o.tag, o.session, o.order_id, 4'd0, 32'd0);
    endfunction

    function void reject(int tag, int session, bit [15:0] order_id, bit [3:0] code, longint at_edge);
      add_event(at_edge, 1'b0, TRC_REJECT, tag, session, order_id, code, 32'd0);
      if (code == MST_ST_REJ_THROTTLED) counters[session][CNT_THROTTLED]++;
    endfunction

    // An ARM first taken as accepted that turned out rejected: its arm and commit are undone. The
    // search stops at its own ARM event, because order ids repeat once the count wraps.
    function void unarm(mst_order o);
      for (int i = events.size() - 1; i >= 0; i--)
        if (events[i].order_id == o.order_id && events[i].session == o.session &&
            (events[i].kind == TRC_ARM || events[i].kind == TRC_COMMIT)) begin
          bit armed;
          armed = events[i].kind == TRC_ARM;
          counters[o.session][armed ? CNT_ARMS : CNT_COMMITS]--;
          events.delete(i);
          if (armed) break;
        end
    endfunction

    // A rejected ARM gets its own order record, with wire times of 0
    function void reject_record(int session, int tmpl, bit [15:0] order_id, bit [3:0] code, longint at_edge);
      order_record_t r;
      r.session = 6'(session);
      r.tmpl = 3'(tmpl);
      r.status = code;
      r.arm_ts = stamp(at_edge);
      r.first_ts = 0;
      r.last_ts = 0;
      records[order_id] = r;
    endfunction

    // Final event, wire events and record of an order that the scoreboard has judged
    function void finish(mst_order o, mst_template t, bit [3:0] code, longint final_edge);
      order_record_t r;
      if (final_counter(code) >= 0) counters[o.session][final_counter(code)]++;
      add_event(final_edge, 1'b0, final_event_kind(code), o.tag, o.session, o.order_id, code, 32'd0);
      r.session = 6'(o.session);
      r.tmpl = 3'(o.tmpl);
      r.status = code;
      r.arm_ts = stamp(o.arm_edge);
      r.first_ts = 0;
      r.last_ts = 0;
      if (o.start_edge >= 0) begin
        r.first_ts = stamp(o.start_edge);
        add_event(o.start_edge, 1'b1, TRC_FIRST_WORD, o.tag, o.session, o.order_id, 4'd0,
                  latency32(o.arm_edge, o.start_edge));
        if (o.end_edge >= 0) begin
          r.last_ts = stamp(o.end_edge);
          add_event(o.end_edge, 1'b1, TRC_LAST_WORD, o.tag, o.session, o.order_id, 4'd0,
                    latency32(o.arm_edge, o.end_edge));
        end
      end
      records[o.order_id] = r;
    endfunction

    // A retransmission may be stamped anywhere from its start word to the span after its terminate
    function void retransmit(int session, longint start_edge, longint end_edge);
      counters[session][CNT_RETRANSMITS]++;
      add_event(start_edge, 1'b0, TRC_RETRANSMIT, 0, session, 16'd0, 4'd0, 32'd0, 1'b0, int'(end_edge - start_edge));
    endfunction
  endclass

  // REGISTER FILE

  // A register whose reset value the interface does not give is known only after a write.
  typedef struct {
    bit [31:0] value;
    bit [31:0] reset_value;
    bit [31:0] mask;         // bits that hold data, the others read 0
    bit [31:0] align;        // low bits that a write must leave clear, or SLVERR
    bit        known;
    bit        reset_known;
    bit        readable;
    bit        writable;
    bit        bus_reset;    // returned to its reset value by rst_bus as well as rst
  } reg_model_t;

  localparam bit [19:0] REG_DMA_CONTROL_ADDR = MST_REG_DMA + 20'h000;

  class mst_reg_file_model;
    reg_model_t regs[bit [19:0]];

    function void add(bit [19:0] addr, bit [31:0] reset_value, bit readable, bit writable, bit bus_reset,
                      bit [31:0] mask = '1, bit [31:0] align = '0, bit reset_known = 1'b1);
      reg_model_t r;
      r.reset_value = reset_value & mask;
      r.value = r.reset_value;
      r.mask = mask;
      r.align = align;
      r.reset_known = reset_known;
      r.known = reset_known;
      r.readable = readable;
      r.writable = writable;
      r.bus_reset = bus_reset;
      regs[addr] = r;
    endfunction

    function new();
      // global
      add(MST_REG_GLOBAL + 20'h000, 32'h4D53_5430, 1'b1, 1'b0, 1'b0);
      add(MST_REG_GLOBAL + 20'h004, 32'h0001_0000, 1'b1, 1'b0, 1'b0);
      add(MST_REG_GLOBAL + 20'h01C, 32'd391, 1'b1, 1'b1, 1'b0);
      add(MST_REG_GLOBAL + 20'h020, 32'd1000, 1'b1, 1'b1, 1'b0);
      add(MST_REG_GLOBAL + 20'h024, 32'd1_000_000, 1'b1, 1'b1, 1'b0);
      add(MST_REG_GLOBAL + 20'h028, 32'd1_000_000, 1'b1, 1'b1, 1'b0);
      add(MST_REG_GLOBAL + 20'h02C, 32'd60_000_000, 1'b1, 1'b1, 1'b0);
      add(MST_REG_GLOBAL + 20'h030, 32'd40_000, 1'b1, 1'b1, 1'b0);
      add(MST_REG_GLOBAL + 20'h040, 32'd16, 1'b1, 1'b1, 1'b0);
      add(MST_REG_GLOBAL + 20'h044, 32'd1024, 1'b1, 1'b1, 1'b0);
      add(MST_REG_GLOBAL + 20'h04C, 32'd0, 1'b1, 1'b1, 1'b0);
      for (int k = 0; k < 4; k++) add(MST_REG_GLOBAL + 20'h058 + 20'(4 * k), 32'd0, 1'b0, 1'b1, 1'b0);

      // ARP cache addresses, no reset value given
      for (int e = 0; e < 8; e++) add(MST_REG_ARP + 20'(16 * e), 32'd0, 1'b1, 1'b1, 1'b0, '1, '0, 1'b0);

      // receive limits
      add(MST_REG_RX + 20'h000, 32'd10, 1'b1, 1'b1, 1'b0, 32'h0000_FFFF);
      add(MST_REG_RX + 20'h004, 32'd5_000_000, 1'b1, 1'b1, 1'b0);
      add(MST_REG_RX + 20'h008, 32'd200, 1'b1, 1'b1, 1'b0, 32'h0000_FFFF);
      add(MST_REG_RX + 20'h00C, 32'd1_000_000, 1'b1, 1'b1, 1'b0);

      // DMA rings
      add(REG_DMA_CONTROL_ADDR, 32'd0, 1'b1, 1'b1, 1'b1, 32'h0000_0007);
      add(MST_REG_DMA + 20'h010, 32'd0, 1'b1, 1'b1, 1'b1, '1, 32'h0000_000F);
      add(MST_REG_DMA + 20'h014, 32'd0, 1'b1, 1'b1, 1'b1);
      add(MST_REG_DMA + 20'h018, 32'd0, 1'b1, 1'b1, 1'b1, '1, '0, 1'b0);
      add(MST_REG_DMA + 20'h050, 32'd0, 1'b1, 1'b1, 1'b1, '1, 32'h0000_001F);
      add(MST_REG_DMA + 20'h054, 32'd0, 1'b1, 1'b1, 1'b1);
    endfunction

    // Addresses that no region decodes
    function bit decode_error(bit [19:0] addr);
      if (addr[19:12] <= 8'h02) return 1'b0;
      if (addr[19:16] == 4'h0) return 1'b1;
      return addr[19:16] == 4'h3 || addr[19:16] == 4'h5 || addr[19:16] >= 4'h9;
    endfunction

    // Offsets of the global region that no register holds
    function bit undefined_offset(bit [19:0] addr);
      return addr[19:12] == 8'h00 && addr[11:0] >= 12'h068;
    endfunction

    function bit modeled(bit [19:0] addr);
      return regs.exists({addr[19:2], 2'b00}) || decode_error(addr) || undefined_offset(addr);
    endfunction

    // The ring whose base or size a register holds, or -1
    function int base_ring(bit [19:0] word);
      case (word)
        MST_REG_DMA + 20'h010, MST_REG_DMA + 20'h014, MST_REG_DMA + 20'h018: return 0;
        MST_REG_DMA + 20'h050, MST_REG_DMA + 20'h054: return 2;
        default: return -1;
      endcase
    endfunction

    // One served access. Returns 0 when the outcome depends on a value that the model does not know.
    function bit access(bit write, bit [19:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                        output bit [31:0] rdata);
      bit [19:0] word;
      bit [31:0] merged;
      word = {addr[19:2], 2'b00};
      resp = MST_RESP_OKAY;
      rdata = 32'd0;
      if (decode_error(addr)) begin
        resp = MST_RESP_DECERR;
        return 1'b1;
      end
      if (!regs.exists(word)) begin
        resp = MST_RESP_SLVERR;
        return undefined_offset(addr);
      end
      if (!write) begin
        rdata = regs[word].readable ? regs[word].value : 32'd0;
        return regs[word].known || !regs[word].readable;
      end
      if (!regs[word].writable) begin
        resp = MST_RESP_SLVERR;
        return 1'b1;
      end
      if (base_ring(word) >= 0 && regs[REG_DMA_CONTROL_ADDR].value[base_ring(word)]) begin
        resp = MST_RESP_SLVERR;
        return 1'b1;
      end
      merged = regs[word].value;
      for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
      if ((merged & regs[word].align) != 0) begin
        resp = MST_RESP_SLVERR;
        return regs[word].known || strb == 4'hF;
      end
      regs[word].value = merged & regs[word].mask;
      regs[word].known = regs[word].known || strb == 4'hF;
      return 1'b1;
    endfunction

    function void reset_core();
      foreach (regs[a]) begin
        regs[a].value = regs[a].reset_value;
        regs[a].known = regs[a].reset_known;
      end
    endfunction

    function void reset_bus();
      foreach (regs[a])
        if (regs[a].bus_reset) begin
          regs[a].value = regs[a].reset_value;
          regs[a].known = regs[a].reset_known;
        end
    endfunction
  endclass

  // REGISTER PORT ACROSS RST AND RST_BUS

  // What the port showed in the cycle before one edge, and the resets that are high on that edge
  typedef struct {
    bit        rst;
    bit        rst_bus;
    bit        awvalid, awready, wvalid, wready, bvalid, bready;
    bit        arvalid, arready, rvalid, rready;
    bit [19:0] awaddr, araddr;
    bit [31:0] wdata;
    bit [3:0]  wstrb;
    bit [1:0]  bresp, rresp;
    bit [31:0] rdata;
  } axil_edge_t;

  class mst_reg_access;
    bit        write;
    bit [19:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    longint    address_edge = -1;   // AW or AR taken
    longint    data_edge = -1;      // W taken
    longint    start_edge = -1;     // in service from this edge, -1 while not known
    longint    valid_edge = -1;     // edge that raised the response valid
    longint    answer_edge = -1;    // response taken by the host
    longint    met_edge = -1;       // first edge on which rst met it
    longint    ended_edge = -1;     // rst_bus edge that ended it
    bit        carried_out;         // made before rst_bus ended it
    bit        predicted;           // expected response known
    bit [1:0]  resp;                // expected
    bit [31:0] rdata;
    bit [1:0]  seen_resp;
    bit [31:0] seen_rdata;

    function bit complete();
      return address_edge >= 0 && (!write || data_edge >= 0);
    endfunction

    function longint taken_edge();
      return (data_edge > address_edge) ? data_edge : address_edge;
    endfunction

    function string name();
      return $sformatf("%s of %05h", write ? "write" : "read", addr);
    endfunction
  endclass

  // The register port seen edge by edge. It serves one access at a time. An access starts on the
  // first edge after both its last part and the previous response were taken. rst meets an
  // access that has a part taken and no response valid, which then gets SLVERR with 0 and no
  // effect. rst_bus ends every access the port holds, with no response, on both sides.
  class mst_reg_port_model;
    mst_reg_file_model regs;
    mst_reg_access     writes[$];     // open at the port, oldest first
    mst_reg_access     reads[$];
    mst_reg_access     service;       // started, response not yet valid
    mst_reg_access     finished[$];   // answered or ended, in the order they left
    string             errors[$];
    longint            last_edge = -1;
    longint            last_answer_edge = -1;
    bit                start_known = 1'b1;   // cleared while a region may still answer an ended access
    bit [1:0]          held_bresp;
    bit [1:0]          held_rresp;
    bit [31:0]         held_rdata;
    bit                held_b, held_r;
    bit                stray_b, stray_r;     // a response with no access, reported once
    bit                loud_reported;        // a ready high in reset, reported once a reset
    int                unmodeled;            // accesses of registers outside the model, not judged
    int                answered;
    int                timed;                // responses whose edge was checked

    function new();
      regs = new();
    endfunction

    function void error(longint e, string what);
      errors.push_back($sformatf("edge %0d: %s", e, what));
    endfunction

    function int open_count();
      return writes.size() + reads.size();
    endfunction

    // After a lost response has been reported, so that later accesses are judged on their own
    function void drop_open();
      writes.delete();
      reads.delete();
      service = null;
      held_b = 1'b0;
      held_r = 1'b0;
      start_known = 1'b0;
    endfunction

    // Edges from the start of an access to its response, where the interface gives them
    function int latency(bit [19:0] addr);
      if (addr[19:12] == 8'h00 || regs.decode_error(addr)) return 1;
      if (addr[19:16] == 4'h8) return 2;
      return -1;
    endfunction

    // The access's effect and expected response, from the register file as it stands
    function void predict(mst_reg_access a, longint e);
      bit [31:0] rdata;
      bit [1:0] resp;
      if (a.met_edge >= 0) begin
        a.resp = MST_RESP_SLVERR;
        a.rdata = 32'd0;
        a.predicted = 1'b1;
        return;
      end
      if (!regs.modeled(a.addr)) begin
        unmodeled++;
        return;
      end
      a.predicted = regs.access(a.write, a.addr, a.data, a.strb, resp, rdata);
      a.resp = resp;
      a.rdata = rdata;
    endfunction

    // Edge that must raise the response of an access, or -1 where the interface leaves it open
    function longint due_edge(mst_reg_access a);
      if (a.start_edge < 0) return -1;
      if (a.met_edge >= 0) return (a.start_edge < a.met_edge) ? a.met_edge : a.start_edge + 1;
      if (latency(a.addr) < 0) return -1;
      return a.start_edge + latency(a.addr);
    endfunction

    function void check_answer(mst_reg_access a);
      answered++;
      if (!a.predicted) return;
      if (a.seen_resp !== a.resp || (!a.write && a.seen_rdata !== a.rdata))
        error(a.answer_edge, $sformatf("%s answered %b with %08h, %b with %08h expected%s", a.name(), a.seen_resp,
                                       a.seen_rdata, a.resp, a.rdata, a.met_edge >= 0 ? " (met by rst)" : ""));
    endfunction

    function void end_all(longint e, ref mst_reg_access q[$]);
      foreach (q[k]) begin
        q[k].ended_edge = e;
        // carried out when it started before this edge and rst had not met it
        if (q[k].start_edge >= 0 && q[k].start_edge < e && q[k].met_edge < 0) begin
          if (q[k].valid_edge < 0) predict(q[k], e);
          q[k].carried_out = 1'b1;
        end
        if (q[k].valid_edge < 0 && q[k].start_edge >= 0 && q[k].start_edge < e) start_known = 1'b0;
        finished.push_back(q[k]);
      end
      q.delete();
    endfunction

    // The oldest complete access starts when the port is free
    function void try_start(longint e);
      mst_reg_access a;
      if (service != null) return;
      a = null;
      if (writes.size() > 0 && writes[0].complete() && writes[0].start_edge < 0 && writes[0].valid_edge < 0) a = writes[0];
      if (reads.size() > 0 && reads[0].start_edge < 0 && reads[0].valid_edge < 0 &&
          (a == null || reads[0].address_edge < a.taken_edge()))
        a = reads[0];
      if (a == null) return;
      if (held_b || held_r) return;
      if (!start_known) return;
      a.start_edge = ((a.taken_edge() > last_answer_edge) ? a.taken_edge() : last_answer_edge) + 1;
      service = a;
    endfunction

    function void response_valid(mst_reg_access a, longint e);
      longint due;
      a.valid_edge = e - 1;
      if (service == a) service = null;
      predict(a, e);
      due = due_edge(a);
      if (due >= 0) begin
        timed++;
        if (a.valid_edge != due)
          error(e, $sformatf("%s: response valid from edge %0d, edge %0d expected (taken on %0d, started on %0d%s)",
                             a.name(), a.valid_edge, due, a.taken_edge(), a.start_edge,
                             a.met_edge >= 0 ? $sformatf(", met by rst on %0d", a.met_edge) : ""));
      end
    endfunction

    function void step(longint e, axil_edge_t p);
      mst_reg_access a;
      if (last_edge >= 0 && e != last_edge + 1) error(e, $sformatf("edge %0d skipped", last_edge + 1));
      last_edge = e;

      // no part is taken on an edge of either reset, and the readies follow the resets
      if (!p.rst && !p.rst_bus) loud_reported = 1'b0;
      if (!loud_reported && (p.rst || p.rst_bus) && (p.awready || p.wready || p.arready)) begin
        error(e, $sformatf("a ready is high on an edge on which %s is high", p.rst_bus ? "rst_bus" : "rst"));
        loud_reported = 1'b1;
      end

      // responses hold while they wait
      if (held_b && (!p.bvalid || p.bresp !== held_bresp)) error(e, "BVALID or BRESP changed before the response was taken");
      if (held_r && (!p.rvalid || p.rresp !== held_rresp || p.rdata !== held_rdata))
        error(e, "RVALID, RRESP or RDATA changed before the response was taken");

      // rst_bus ends both sides
      if (p.rst_bus) begin
        service = null;
        end_all(e, writes);
        end_all(e, reads);
        regs.reset_bus();
        if (p.rst) regs.reset_core();
        held_b = 1'b0;
        held_r = 1'b0;
        return;
      end

      // a response valid before this edge belongs to the access in service
      if (p.bvalid) begin
        if (writes.size() == 0 || !writes[0].complete() || writes[0].taken_edge() >= e) begin
          if (!stray_b) error(e, "BVALID with no write owed a response");
          stray_b = 1'b1;
        end else if (writes[0].valid_edge < 0) response_valid(writes[0], e);
      end
      if (p.rvalid) begin
        if (reads.size() == 0 || reads[0].address_edge >= e) begin
          if (!stray_r) error(e, "RVALID with no read owed a response");
          stray_r = 1'b1;
        end else if (reads[0].valid_edge < 0) response_valid(reads[0], e);
      end
      if (!p.bvalid) stray_b = 1'b0;
      if (!p.rvalid) stray_r = 1'b0;
      held_b = p.bvalid && !p.bready;
      held_r = p.rvalid && !p.rready;
      held_bresp = p.bresp;
      held_rresp = p.rresp;
      held_rdata = p.rdata;

      // rst meets every access with a part taken and no response valid
      if (p.rst) begin
        foreach (writes[k])
          if (writes[k].valid_edge < 0 && writes[k].met_edge < 0) writes[k].met_edge = e;
        foreach (reads[k])
          if (reads[k].valid_edge < 0 && reads[k].met_edge < 0) reads[k].met_edge = e;
        regs.reset_core();
      end

      // responses taken
      if (p.bvalid && p.bready && writes.size() > 0 && writes[0].valid_edge >= 0) begin
        a = writes.pop_front();
        a.answer_edge = e;
        a.seen_resp = p.bresp;
        check_answer(a);
        finished.push_back(a);
        last_answer_edge = e;
        start_known = 1'b1;
      end
      if (p.rvalid && p.rready && reads.size() > 0 && reads[0].valid_edge >= 0) begin
        a = reads.pop_front();
        a.answer_edge = e;
        a.seen_resp = p.rresp;
        a.seen_rdata = p.rdata;
        check_answer(a);
        finished.push_back(a);
        last_answer_edge = e;
        start_known = 1'b1;
      end

      // parts taken on this edge
      if ((p.rst || p.rst_bus) && ((p.awvalid && p.awready) || (p.wvalid && p.wready) || (p.arvalid && p.arready)))
        error(e, "a part of an access was taken on an edge on which rst is high");
      if (p.awvalid && p.awready) begin
        a = null;
        foreach (writes[k])
          if (a == null && writes[k].address_edge < 0) a = writes[k];
        if (a == null) begin
          a = new();
          a.write = 1'b1;
          writes.push_back(a);
        end
        a.addr = p.awaddr;
        a.address_edge = e;
      end
      if (p.wvalid && p.wready) begin
        a = null;
        foreach (writes[k])
          if (a == null && writes[k].data_edge < 0) a = writes[k];
        if (a == null) begin
          a = new();
          a.write = 1'b1;
          writes.push_back(a);
        end
        a.data = p.wdata;
        a.strb = p.wstrb;
        a.data_edge = e;
      end
      if (p.arvalid && p.arready) begin
        a = new();
        a.write = 1'b0;
        a.addr = p.araddr;
        a.address_edge = e;
        reads.push_back(a);
      end
      try_start(e);
    endfunction
  endclass

endpackage
