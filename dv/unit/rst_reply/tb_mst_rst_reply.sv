`timescale 1ns / 1ps

module tb_mst_rst_reply;

  localparam real CLK_HALF = 1.28;
  localparam int CYCLES = 60_000;
  localparam int QUEUE_DEPTH = 2;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #(CLK_HALF) clk = ~clk;

  // DUT
  logic tick = 1'b0;
  logic [15:0] cfg_rst_limit = 16'd4;
  logic [31:0] cfg_rst_interval = 32'd6;
  logic prs_rsp_valid = 1'b0;
  logic [47:0] prs_rsp_mac = '0;
  logic prs_rsp_vlan = 1'b0;
  logic [15:0] prs_rsp_tci = '0;
  logic [31:0] prs_rsp_ip = '0;
  logic [15:0] prs_rsp_peer_port = '0;
  logic [15:0] prs_rsp_local_port = '0;
  logic [31:0] prs_rsp_seq = '0;
  logic [31:0] prs_rsp_ack = '0;
  logic [7:0] prs_rsp_flags = '0;
  logic [10:0] prs_rsp_len = '0;
  logic eng_rsp_valid = 1'b0;
  logic [5:0] eng_rsp_session = '0;
  logic [31:0] eng_rsp_peer_ip = '0;
  logic [15:0] eng_rsp_peer_port = '0;
  logic [15:0] eng_rsp_local_port = '0;
  logic [31:0] eng_rsp_seq = '0;
  logic [31:0] eng_rsp_ack = '0;
  logic [7:0] eng_rsp_flags = '0;
  logic [10:0] eng_rsp_len = '0;
  logic [63:0] stb_vlan_on_vec = '0;
  logic [1023:0] stb_vlan_tci_vec = '0;
  logic [511:0] stb_hop_match = '0;
  logic [7:0] stb_arp_valid = '0;
  logic [383:0] stb_arp_mac = '0;
  logic rsp_pending;
  logic sch_rsp_take = 1'b0;
  logic bld_rsp_done = 1'b0;
  logic [47:0] rsp_mac;
  logic rsp_vlan;
  logic [15:0] rsp_tci;
  logic [31:0] rsp_ip;
  logic [15:0] rsp_peer_port;
  logic [15:0] rsp_local_port;
  logic [31:0] rsp_seq;
  logic [31:0] rsp_ack;
  logic [7:0] rsp_flags;
  logic [15:0] rsp_ip_sum;
  logic [15:0] rsp_tcp_sum;
  logic [31:0] rsp_cnt_sent;
  logic [31:0] rsp_cnt_dropped;

  mst_rst_reply u_dut (.*);

  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%s", what);
    end
  endtask

  // REFERENCE REPLY
  // The reset of RFC 9293 section 3.10.7.1 and the header sums as a plain RFC 1071 sum.
  typedef struct {
    logic [47:0] mac;
    bit vlan;
    logic [15:0] tci;
    logic [31:0] ip;
    logic [15:0] peer_port;
    logic [15:0] local_port;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [7:0] flags;
    logic [15:0] ip_sum;
    logic [15:0] tcp_sum;
  } reply_t;

  function automatic logic [15:0] fold(longint unsigned total);
    while (total > 64'hffff) total = (total & 64'hffff) + (total >> 16);
    return total[15:0];
  endfunction

  function automatic reply_t reply_of(logic [47:0] mac, bit vlan, logic [15:0] tci,
                                      logic [31:0] ip, logic [15:0] peer_port,
                                      logic [15:0] local_port, logic [31:0] seq,
                                      logic [31:0] ack, logic [7:0] flags, logic [10:0] len);
    reply_t r;
    longint unsigned seg_len = len + flags[1] + flags[0];
    r.mac = mac;
    r.vlan = vlan;
    r.tci = tci;
    r.ip = ip;
    r.peer_port = peer_port;
    r.local_port = local_port;
    if (flags[4]) begin
      r.seq = ack;
      r.ack = 32'd0;
      r.flags = 8'h04;
    end else begin
      r.seq = 32'd0;
      r.ack = 32'(seq + seg_len);
      r.flags = 8'h14;
    end
    // version, length 0, identification 0, DF, TTL 64, TCP, peer address (the builder adds
    // LOCAL_IP)
    r.ip_sum = fold(64'h4500 + 64'h4000 + 64'h4006 + ip[31:16] + ip[15:0]);
    // peer address, protocol and ports of the pseudo-header and header, length excluded
    r.tcp_sum = fold(64'(ip[31:16]) + ip[15:0] + 6 + local_port + peer_port);
    return r;
  endfunction

  function automatic reply_t reference();
    return reply_of(prs_rsp_mac, prs_rsp_vlan, prs_rsp_tci, prs_rsp_ip, prs_rsp_peer_port,
                    prs_rsp_local_port, prs_rsp_seq, prs_rsp_ack, prs_rsp_flags, prs_rsp_len);
  endfunction

  // A request of the engine for a session that closed takes the session's VLAN register and the
  // MAC of the lowest valid ARP entry that holds its next hop, or 0 with none.
  function automatic reply_t engine_reference();
    logic [47:0] mac = 48'd0;
    for (int entry = 7; entry >= 0; entry--)
      if (stb_hop_match[eng_rsp_session*8+entry] && stb_arp_valid[entry])
        mac = stb_arp_mac[entry*48+:48];
    return reply_of(mac, stb_vlan_on_vec[eng_rsp_session], stb_vlan_tci_vec[eng_rsp_session*16+:16],
                    eng_rsp_peer_ip, eng_rsp_peer_port, eng_rsp_local_port, eng_rsp_seq,
                    eng_rsp_ack, eng_rsp_flags, eng_rsp_len);
  endfunction

  // REFERENCE LIMIT AND QUEUE
  reply_t built;
  bit built_valid = 1'b0;
  reply_t queue[$];
  longint elapsed = 0;
  int granted = 0;
  int sent = 0;
  int dropped = 0;
  int limited = 0;
  int full_drops = 0;

  // An engine request is built on the edge after it arrives, or later behind parser requests.
  reply_t engine_waiting;
  bit engine_wait = 1'b0;
  int engine_built = 0;
  int engine_delayed = 0;

  always @(posedge clk) begin
    if (rst) begin
      built_valid = 1'b0;
      engine_wait = 1'b0;
      queue.delete();
      elapsed = 0;
      granted = 0;
      sent = 0;
      dropped = 0;
    end else begin
      automatic bit restart = tick && (elapsed + 1 >= cfg_rst_interval);
      automatic int in_window = restart ? 0 : granted;
      automatic bit room = queue.size() < QUEUE_DEPTH;
      automatic bit allow = in_window < cfg_rst_limit;
      automatic bit push = built_valid && room && allow;
      if (restart) elapsed = 0;
      else if (tick) elapsed++;
      granted = in_window + (built_valid && room && allow);
      if (built_valid) begin
        if (push) sent++;
        else dropped++;
        if (!room) full_drops++;
        else if (!allow) limited++;
      end
      if (bld_rsp_done && queue.size() != 0) void'(queue.pop_front());
      if (push) queue.push_back(built);
      built_valid = prs_rsp_valid || engine_wait;
      if (prs_rsp_valid) begin
        built = reference();
        if (engine_wait) engine_delayed++;
      end else if (engine_wait) begin
        built = engine_waiting;
        engine_wait = 1'b0;
        engine_built++;
      end
      if (eng_rsp_valid) begin
        check(!engine_wait, "engine request arrived while the one before it waited");
        engine_waiting = engine_reference();
        engine_wait = 1'b1;
      end
    end
  end

  // SCHEDULER AND BUILDER
  // A taken reply is released after a few cycles, as the builder does in its layout cycle.
  int release_delay = 3;
  bit taken = 1'b0;
  int taken_age = 0;
  int replies_checked = 0;

  always @(negedge clk) begin
    sch_rsp_take = 1'b0;
    bld_rsp_done = 1'b0;
    if (!rst) begin
      if (taken) begin
        taken_age++;
        check(!rsp_pending, "head offered again while taken");
        if (taken_age >= release_delay) begin
          bld_rsp_done = 1'b1;
          taken = 1'b0;
        end
      end else if (rsp_pending && $urandom_range(0, 3) == 0) begin
        check(queue.size() != 0, "reply offered with none queued");
        if (queue.size() != 0) begin
          automatic reply_t e = queue[0];
          check(
              rsp_mac == e.mac && rsp_vlan == e.vlan && rsp_tci == e.tci && rsp_ip == e.ip &&
                    rsp_peer_port == e.peer_port && rsp_local_port == e.local_port,
              $sformatf("reply addresses %h %b %h %h %0d %0d, expected %h %b %h %h %0d %0d",
                        rsp_mac, rsp_vlan, rsp_tci, rsp_ip, rsp_peer_port, rsp_local_port,
                        e.mac, e.vlan, e.tci, e.ip, e.peer_port, e.local_port));
          check(rsp_seq == e.seq && rsp_ack == e.ack && rsp_flags == e.flags, $sformatf(
                "reply SEQ %h ACK %h flags %h, expected %h %h %h", rsp_seq, rsp_ack, rsp_flags,
                e.seq, e.ack, e.flags));
          check(rsp_ip_sum == e.ip_sum && rsp_tcp_sum == e.tcp_sum, $sformatf(
                "reply sums %h %h, expected %h %h", rsp_ip_sum, rsp_tcp_sum, e.ip_sum,
                e.tcp_sum));
          replies_checked++;
        end
        sch_rsp_take = 1'b1;
        taken = 1'b1;
        taken_age = 0;
      end else begin
        check(rsp_pending == (queue.size() != 0), $sformatf(
              "pending %b with %0d queued", rsp_pending, queue.size()));
      end
    end
  end

  // STIMULUS
  int gap = 0;
  int request_percent = 30;
  int engine_percent = 0;  // engine requests, with both sources one request in two cycles at most

  // Session registers and ARP cache, redrawn now and then
  task automatic random_tables();
    stb_vlan_on_vec = {$urandom, $urandom};
    for (int i = 0; i < 32; i++) stb_vlan_tci_vec[i*32+:32] = $urandom;
    for (int i = 0; i < 16; i++) stb_hop_match[i*32+:32] = $urandom & $urandom;
    stb_arp_valid = $urandom;
    for (int i = 0; i < 12; i++) stb_arp_mac[i*32+:32] = $urandom;
  endtask

  task automatic random_engine_request();
    eng_rsp_session = $urandom;
    eng_rsp_peer_ip = $urandom;
    eng_rsp_peer_port = $urandom;
    eng_rsp_local_port = $urandom;
    eng_rsp_seq = ($urandom_range(0, 7) == 0) ? 32'hffff_fff0 + $urandom_range(0, 15) : $urandom;
    eng_rsp_ack = $urandom;
    eng_rsp_flags = $urandom & 8'hfb;
    eng_rsp_len = ($urandom_range(0, 3) == 0) ? 11'd0 : 11'($urandom_range(0, 1460));
  endtask

  task automatic random_request();
    prs_rsp_mac = {$urandom, $urandom};
    prs_rsp_vlan = $urandom_range(0, 1);
    prs_rsp_tci = $urandom;
    prs_rsp_ip = $urandom;
    prs_rsp_peer_port = $urandom;
    prs_rsp_local_port = $urandom;
    prs_rsp_seq = ($urandom_range(0, 7) == 0) ? 32'hffff_fff0 + $urandom_range(0, 15) : $urandom;
    prs_rsp_ack = $urandom;
    prs_rsp_flags = $urandom & 8'hfb;
    prs_rsp_len = ($urandom_range(0, 3) == 0) ? 11'd0 : 11'($urandom_range(0, 1460));
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      tick = (gap >= 3) && ($urandom_range(0, 5) == 0);
      gap = tick ? 0 : gap + 1;
      if (engine_percent == 0) begin
        prs_rsp_valid = ($urandom_range(0, 99) < request_percent);
      end else begin
        prs_rsp_valid = !prs_rsp_valid && ($urandom_range(0, 99) < request_percent);
        eng_rsp_valid = !eng_rsp_valid && ($urandom_range(0, 99) < engine_percent);
        if (eng_rsp_valid) random_engine_request();
        if ($urandom_range(0, 199) == 0) random_tables();
      end
      if (prs_rsp_valid) random_request();
    end
    @(negedge clk);
    prs_rsp_valid = 1'b0;
    eng_rsp_valid = 1'b0;
    tick = 1'b0;
    gap = 1;
  endtask

  task automatic drain();
    repeat (200) @(negedge clk);
    check(queue.size() == 0 && !rsp_pending, "queue left with replies");
    check(rsp_cnt_sent == sent && rsp_cnt_dropped == dropped, $sformatf(
          "counters sent %0d dropped %0d, expected %0d %0d", rsp_cnt_sent, rsp_cnt_dropped, sent,
          dropped));
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // mixed traffic against the limit and the queue
    run(CYCLES);
    drain();

    // slow builder: the queue fills and drops
    release_delay = 40;
    cfg_rst_limit = 16'hffff;
    run(CYCLES / 4);
    drain();

    // a limit of 0 sends nothing
    release_delay = 3;
    cfg_rst_limit = 16'd0;
    run(2000);
    drain();

    // reset with replies queued and taken, then a request in the first cycle after it
    cfg_rst_limit = 16'd5;
    run(500);
    @(negedge clk);
    rst = 1'b1;
    taken = 1'b0;
    repeat (2) @(negedge clk);
    check(!rsp_pending && rsp_cnt_sent == 0 && rsp_cnt_dropped == 0, "cleared by reset");
    rst = 1'b0;
    prs_rsp_valid = 1'b1;
    random_request();
    run(CYCLES / 4);
    drain();

    // engine requests beside parser requests, then engine requests alone against the limit
    random_tables();
    release_delay = 3;
    cfg_rst_limit = 16'd6;
    request_percent = 45;
    engine_percent = 60;
    run(CYCLES / 2);
    drain();
    request_percent = 0;
    engine_percent = 80;
    cfg_rst_limit = 16'hffff;
    release_delay = 12;
    run(CYCLES / 4);
    drain();
    check(engine_built > 1000 && engine_delayed > 200, $sformatf(
          "%0d engine replies built, %0d behind a parser request", engine_built,
          engine_delayed));

    check(replies_checked > 2000 && limited > 500 && full_drops > 500, $sformatf(
          "%0d replies checked, %0d limited, %0d dropped on a full queue", replies_checked,
          limited, full_drops));
    if (errors != 0) $fatal(1, "FAIL: %0d of %0d checks failed", errors, checks);
    $display("PASS tb_mst_rst_reply: %0d checks, %0d replies, %0d limited, %0d on a full queue",
             checks, replies_checked, limited, full_drops);
    $finish;
  end

endmodule
