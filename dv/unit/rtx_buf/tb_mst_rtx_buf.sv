`timescale 1ns / 1ps

module tb_mst_rtx_buf;

  localparam int SESSIONS = 64;
  localparam int BLOCKS = 2048;
  localparam int RESERVE = 1024;
  localparam int WATCHDOG = 400000;

  localparam logic [2:0] TXE_ORDER = 3'd0;
  localparam logic [2:0] TXE_HOST = 3'd1;
  localparam logic [2:0] TXE_RETX = 3'd2;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_bus = 1'b0;
  always #1.28 clk = ~clk;

  // DUT PORTS
  logic [11:0] cfg_order_reserve = 12'(RESERVE);
  logic ord_rsv_req = 1'b0;
  logic [1:0] ord_rsv_count = 2'd0;
  logic rtb_rsv_ok;
  logic ord_rsv_release = 1'b0;
  logic [3:0] ord_rsv_release_count = 4'd0;
  logic pt_valid = 1'b0;
  logic [63:0] pt_data = '0;
  logic [7:0] pt_keep = '0;
  logic pt_first = 1'b0;
  logic pt_last = 1'b0;
  logic pt_abort = 1'b0;
  logic pt_copy = 1'b0;
  logic [6:0] pt_payload_pos = '0;
  logic [8:0] pt_payload_len = '0;
  logic [1:0] pt_tag = '0;
  logic [5:0] pt_session = '0;
  logic [15:0] pt_payload_sum = '0;
  logic bld_txe_valid = 1'b0;
  logic [5:0] bld_txe_session = '0;
  logic [2:0] bld_txe_kind = '0;
  logic [7:0] bld_txe_flags = '0;
  logic [31:0] bld_txe_seq = '0;
  logic bld_txe_good = 1'b0;
  logic eng_una_valid = 1'b0;
  logic [5:0] eng_una_session = '0;
  logic [31:0] eng_una = '0;
  logic eng_reset_stb = 1'b0;
  logic [5:0] eng_reset_session = '0;
  logic dma_seg_valid = 1'b0;
  logic dma_seg_ready;
  logic [5:0] dma_seg_session = '0;
  logic [10:0] dma_seg_len = '0;
  logic [7:0] dma_seg_flags = '0;
  logic dma_dat_valid = 1'b0;
  logic dma_dat_ready;
  logic [127:0] dma_dat_data = '0;
  logic dma_dat_last = 1'b0;
  logic dma_dat_error = 1'b0;
  logic [SESSIONS-1:0] rtb_host_pending;
  logic [SESSIONS-1:0] rtb_host_behind;
  logic [5:0] sch_host_session = '0;
  logic [10:0] rtb_host_head_len;
  logic bld_seg_req = 1'b0;
  logic [5:0] bld_seg_session = '0;
  logic bld_seg_kind = 1'b0;
  logic rtb_seg_ack;
  logic rtb_seg_found;
  logic [31:0] rtb_seg_seq;
  logic [10:0] rtb_seg_len;
  logic [15:0] rtb_seg_psum;
  logic [7:0] rtb_seg_flags;
  logic [10:0] rtb_seg_handle;
  logic bld_seg_start = 1'b0;
  logic bld_seg_cancel = 1'b0;
  logic bld_pay_start = 1'b0;
  logic [10:0] bld_pay_handle = '0;
  logic [10:0] bld_pay_len = '0;
  logic rtb_pay_valid;
  logic [63:0] rtb_pay_data;
  logic rtb_pay_last;

  mst_rtx_buf dut (
      .clk                  (clk),
      .rst                  (rst),
      .rst_bus              (rst_bus),
      .cfg_order_reserve    (cfg_order_reserve),
      .ord_rsv_req          (ord_rsv_req),
      .ord_rsv_count        (ord_rsv_count),
      .rtb_rsv_ok           (rtb_rsv_ok),
      .ord_rsv_release      (ord_rsv_release),
      .ord_rsv_release_count(ord_rsv_release_count),
      .pt_valid             (pt_valid),
      .pt_data              (pt_data),
      .pt_keep              (pt_keep),
      .pt_first             (pt_first),
      .pt_last              (pt_last),
      .pt_abort             (pt_abort),
      .pt_copy              (pt_copy),
      .pt_payload_pos       (pt_payload_pos),
      .pt_payload_len       (pt_payload_len),
      .pt_tag               (pt_tag),
      .pt_session           (pt_session),
      .pt_payload_sum       (pt_payload_sum),
      .bld_txe_valid        (bld_txe_valid),
      .bld_txe_session      (bld_txe_session),
      .bld_txe_kind         (bld_txe_kind),
      .bld_txe_flags        (bld_txe_flags),
      .bld_txe_seq          (bld_txe_seq),
      .bld_txe_good         (bld_txe_good),
      .eng_una_valid        (eng_una_valid),
      .eng_una_session      (eng_una_session),
      .eng_una              (eng_una),
      .eng_reset_stb        (eng_reset_stb),
      .eng_reset_session    (eng_reset_session),
      .dma_seg_valid        (dma_seg_valid),
      .dma_seg_ready        (dma_seg_ready),
      .dma_seg_session      (dma_seg_session),
      .dma_seg_len          (dma_seg_len),
      .dma_seg_flags        (dma_seg_flags),
      .dma_dat_valid        (dma_dat_valid),
      .dma_dat_ready        (dma_dat_ready),
      .dma_dat_data         (dma_dat_data),
      .dma_dat_last         (dma_dat_last),
      .dma_dat_error        (dma_dat_error),
      .rtb_host_pending     (rtb_host_pending),
      .rtb_host_behind      (rtb_host_behind),
      .sch_host_session     (sch_host_session),
      .rtb_host_head_len    (rtb_host_head_len),
      .bld_seg_req          (bld_seg_req),
      .bld_seg_session      (bld_seg_session),
      .bld_seg_kind         (bld_seg_kind),
      .rtb_seg_ack          (rtb_seg_ack),
      .rtb_seg_found        (rtb_seg_found),
      .rtb_seg_seq          (rtb_seg_seq),
      .rtb_seg_len          (rtb_seg_len),
      .rtb_seg_psum         (rtb_seg_psum),
      .rtb_seg_flags        (rtb_seg_flags),
      .rtb_seg_handle       (rtb_seg_handle),
      .bld_seg_start        (bld_seg_start),
      .bld_seg_cancel       (bld_seg_cancel),
      .bld_pay_start        (bld_pay_start),
      .bld_pay_handle       (bld_pay_handle),
      .bld_pay_len          (bld_pay_len),
      .rtb_pay_valid        (rtb_pay_valid),
      .rtb_pay_data         (rtb_pay_data),
      .rtb_pay_last         (rtb_pay_last)
  );

  // REFERENCE MODEL
  // A segment is its bytes, flags and sum. Each session keeps a queue of pending host
  // segments and a queue of sent segments with their sequence numbers.
  typedef struct {
    byte unsigned data[$];
    logic [7:0]   flags;
    logic [15:0]  psum;
    logic [31:0]  seq;
  } segment_t;

  segment_t pending[SESSIONS][$];
  segment_t sent[SESSIONS][$];
  logic [31:0] snd_nxt[SESSIONS];
  logic [31:0] snd_una[SESSIONS];
  int dma_blocks_done = 0;  // blocks of segments whose DMA transfer ended
  int checks = 0;
  int cycle = 0;
  int stat_host = 0;
  int stat_order = 0;
  int stat_abort = 0;
  int stat_retx = 0;
  int stat_wrap = 0;
  int stat_pin = 0;
  int stat_overlap = 0;
  int stat_cancel = 0;
  int stat_stream_hold = 0;
  int stat_lookup_reset = 0;
  int stat_dma_wait = 0;
  int stat_reset = 0;
  int stat_dma_dropped = 0;
  int stat_dma_error = 0;
  int stat_behind = 0;
  realtime reset_time[SESSIONS];  // edge of the last reset of each session
  string current = "";  // the frame being sent, for messages

  function automatic int blocks_of(int len);
    return (len + 127) / 128;
  endfunction

  // RFC 1071 sum of bytes in network order, folded, not inverted
  function automatic logic [15:0] sum_of(const ref byte unsigned data[$]);
    int unsigned acc = 0;
    for (int i = 0; i < data.size(); i += 2) begin
      acc += {data[i], (i + 1 < data.size()) ? data[i+1] : 8'd0};
    end
    while (acc >> 16) acc = (acc & 16'hffff) + (acc >> 16);
    return 16'(acc);
  endfunction

  function automatic int model_blocks();
    int n = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      for (int i = 0; i < pending[s].size(); i++) n += blocks_of(pending[s][i].data.size());
      for (int i = 0; i < sent[s].size(); i++) n += blocks_of(sent[s][i].data.size());
    end
    return n;
  endfunction

  task automatic model_reset();
    for (int s = 0; s < SESSIONS; s++) begin
      pending[s].delete();
      sent[s].delete();
      snd_nxt[s] = (s % 8 == 3) ? 32'hffff_f000 + 32'($urandom_range(0, 2000)) : $urandom();
      snd_una[s] = snd_nxt[s];
      reset_time[s] = -1.0;
    end
  endtask

  // Drops acknowledged segments from the model.
  task automatic model_ack(int s, logic [31:0] una);
    snd_una[s] = una;
    while (sent[s].size() > 0 && (una - sent[s][0].seq) >= sent[s][0].data.size()
           && (una - sent[s][0].seq) < 32'h8000_0000)
      void'(sent[s].pop_front());
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  // RESET BEHAVIOUR
  always @(posedge clk) begin
    if (rst && (dma_seg_ready || dma_dat_ready || rtb_seg_ack || rtb_pay_valid))
      $error("an output is active in reset");
  end

  // DMA DRIVER
  // Segments are queued here and sent with random gaps between beats.
  typedef struct {
    int session;
    segment_t seg;
    int error_beat;  // beat answered with a read error, -1 for none
  } dma_job_t;
  dma_job_t dma_jobs[$];
  bit dma_stop = 0;
  int dma_header_wait = 0;  // cycles the current header has waited for ready
  int dma_resets = 0;  // edges taken with rst or rst_bus high

  task automatic queue_host(int s, int len);
    dma_job_t job;
    job.session = s;
    job.seg.data.delete();
    for (int i = 0; i < len; i++) job.seg.data.push_back(8'($urandom()));
    job.seg.flags = 8'h18;
    job.seg.psum  = sum_of(job.seg.data);
    job.seg.seq   = '0;
    job.error_beat = -1;
    dma_jobs.push_back(job);
  endtask

  // A segment with a read error on one beat must be dropped like one of a reset session.
  task automatic queue_host_error(int s, int len);
    queue_host(s, len);
    dma_jobs[$].error_beat = $urandom_range(0, (len - 1) / 16);
  endtask

  task automatic dma_thread();
    forever begin
      @(negedge clk);
      if (dma_stop || dma_jobs.size() == 0 || rst || rst_bus) continue;
      begin
        dma_job_t job = dma_jobs[0];
        int len = job.seg.data.size();
        int resets = dma_resets;
        realtime accepted;
        dma_seg_valid <= 1'b1;
        dma_seg_session <= 6'(job.session);
        dma_seg_len <= 11'(len);
        dma_seg_flags <= job.seg.flags;
        dma_header_wait = 0;
        do begin
          @(posedge clk);
          if (!dma_seg_ready) dma_header_wait++;
        end while (!dma_seg_ready && !rst && !rst_bus && dma_resets == resets);
        accepted = $realtime;
        dma_header_wait = 0;
        @(negedge clk);
        dma_seg_valid <= 1'b0;
        if (dma_resets != resets) begin
          dma_dat_valid <= 1'b0;
          continue;
        end
        for (int beat = 0; beat * 16 < len; beat++) begin
          logic [127:0] word = '0;
          for (int i = 0; i < 16; i++)
          if (beat * 16 + i < len) word[i*8+:8] = job.seg.data[beat*16+i];
          else word[i*8+:8] = 8'($urandom());
          while ($urandom_range(0, 5) == 0 && dma_resets == resets) begin
            dma_dat_valid <= 1'b0;
            dma_dat_last  <= 1'b0;
            @(negedge clk);
          end
          if (dma_resets != resets) break;
          dma_dat_valid <= 1'b1;
          dma_dat_data  <= word;
          dma_dat_last  <= (beat + 1) * 16 >= len;
          dma_dat_error <= beat == job.error_beat;
          do @(posedge clk); while (!dma_dat_ready && !rst && !rst_bus && dma_resets == resets);
          @(negedge clk);
          if (dma_resets != resets) break;
        end
        dma_dat_valid <= 1'b0;
        dma_dat_last  <= 1'b0;
        dma_dat_error <= 1'b0;
        if (dma_resets == resets) begin
          void'(dma_jobs.pop_front());
          // a segment whose header was taken by the edge of a reset belongs to the old session
          if (accepted <= reset_time[job.session]) stat_dma_dropped++;
          else if (job.error_beat >= 0) stat_dma_error++;
          else pending[job.session].push_back(job.seg);
          dma_blocks_done += blocks_of(len);
        end
      end
    end
  endtask

  // SEGMENT LOOKUP AND PAYLOAD STREAM
  task automatic lookup(int s, bit kind, output bit found, output logic [31:0] seq, output int len,
                        output logic [15:0] psum, output logic [7:0] flags,
                        output logic [10:0] handle);
    int wait_cycles = 0;
    @(negedge clk);
    bld_seg_req <= 1'b1;
    bld_seg_session <= 6'(s);
    bld_seg_kind <= kind;
    @(negedge clk);
    bld_seg_req <= 1'b0;
    while (!rtb_seg_ack) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 8) $error("segment lookup took more than 8 cycles");
    end
    found = rtb_seg_found;
    seq = rtb_seg_seq;
    len = rtb_seg_len;
    psum = rtb_seg_psum;
    flags = rtb_seg_flags;
    handle = rtb_seg_handle;
  endtask

  // The prepared frame starts, or the scheduler cancels it.
  task automatic seg_start();
    @(negedge clk);
    bld_seg_start <= 1'b1;
    @(negedge clk);
    bld_seg_start <= 1'b0;
  endtask

  task automatic seg_cancel();
    @(negedge clk);
    bld_seg_cancel <= 1'b1;
    @(negedge clk);
    bld_seg_cancel <= 1'b0;
  endtask

  // Streams a segment and compares every byte; una_at_word sends an ACK mid-stream.
  task automatic stream_and_check(logic [10:0] handle, input byte unsigned data[$],
                                  input int ack_session = -1, input logic [31:0] ack_value = '0,
                                  input int ack_word = 4, input int reset_session = -1);
    int words = (data.size() + 7) / 8;
    @(negedge clk);
    bld_pay_start <= 1'b1;
    bld_pay_handle <= handle;
    bld_pay_len <= 11'(data.size());
    @(negedge clk);
    bld_pay_start <= 1'b0;
    for (int t = 1; t < 4; t++) begin
      if (rtb_pay_valid) $error("payload word before its cycle");
      @(negedge clk);
    end
    for (int w = 0; w < words; w++) begin
      if (!rtb_pay_valid) $error("payload word %0d missing", w);
      if (rtb_pay_last !== (w == words - 1)) $error("payload last flag wrong at word %0d", w);
      for (int i = 0; i < 8; i++)
      if (w * 8 + i < data.size() && rtb_pay_data[i*8+:8] !== data[w*8+i])
        $error(
            "%s: payload byte %0d is %h, expected %h",
            current,
            w * 8 + i,
            rtb_pay_data[i*8+:8],
            data[w*8+i]
        );
      checks++;
      if (ack_session >= 0 && w == ack_word) begin
        eng_una_valid <= 1'b1;
        eng_una_session <= 6'(ack_session);
        eng_una <= ack_value;
        model_ack(ack_session, ack_value);
      end else begin
        eng_una_valid <= 1'b0;
      end
      eng_reset_stb <= reset_session >= 0 && w == ack_word;
      eng_reset_session <= 6'(reset_session < 0 ? 0 : reset_session);
      @(negedge clk);
      if (reset_session >= 0 && w == ack_word) model_session_reset(reset_session, $realtime - 1.28);
    end
    eng_una_valid <= 1'b0;
    eng_reset_stb <= 1'b0;
    if (rtb_pay_valid) $error("payload word after the last");
  endtask

  // The model forgets every segment of a reset session.
  function automatic void model_session_reset(int s, realtime edge_time);
    pending[s].delete();
    sent[s].delete();
    snd_una[s] = snd_nxt[s];
    reset_time[s] = edge_time;
    stat_reset++;
  endfunction

  task automatic session_reset(int s);
    eng_reset_stb <= 1'b1;
    eng_reset_session <= 6'(s);
    @(posedge clk);
    model_session_reset(s, $realtime);
    @(negedge clk);
    eng_reset_stb <= 1'b0;
  endtask

  // A new connection on the session: SND.UNA and SND.NXT from a fresh ISS.
  task automatic reopen(int s);
    snd_nxt[s] = $urandom();
    ack(s, snd_nxt[s]);
  endtask

  task automatic txe(int s, logic [2:0] kind, logic [31:0] seq, bit good);
    bld_txe_valid <= 1'b1;
    bld_txe_session <= 6'(s);
    bld_txe_kind <= kind;
    bld_txe_flags <= 8'h18;
    bld_txe_seq <= seq;
    bld_txe_good <= good;
    @(negedge clk);
    bld_txe_valid <= 1'b0;
  endtask

  task automatic offer_ack(int s, logic [31:0] una);
    eng_una_valid <= 1'b1;
    eng_una_session <= 6'(s);
    eng_una <= una;
    model_ack(s, una);
  endtask

  task automatic ack(int s, logic [31:0] una);
    offer_ack(s, una);
    @(negedge clk);
    eng_una_valid <= 1'b0;
  endtask

  // HOST SEGMENT: lookup, stream, good end
  task automatic send_host(int s, bit reset_mid = 1'b0, bit reset_late = 1'b0,
                           bit reset_early = 1'b0);
    bit found;
    logic [31:0] seq;
    int len;
    logic [15:0] psum;
    logic [7:0] flags;
    logic [10:0] handle;
    segment_t seg;
    int wait_cycles = 0;
    sch_host_session <= 6'(s);
    @(negedge clk);
    if (pending[s].size() == 0) begin
      if (rtb_host_pending[s]) $error("session %0d pending without a model segment", s);
      return;
    end
    // the list head reloads for a few cycles after each send
    while (!rtb_host_pending[s]) begin
      @(negedge clk);
      if (++wait_cycles > 50) begin
        $error("session %0d has a model segment but no pending flag", s);
        return;
      end
    end
    seg = pending[s][0];
    if (rtb_host_head_len !== seg.data.size())
      $error("session %0d head length %0d, expected %0d", s, rtb_host_head_len, seg.data.size());
    lookup(s, 1'b0, found, seq, len, psum, flags, handle);
    if (!found || len != seg.data.size() || psum !== seg.psum || flags !== seg.flags)
      $error(
          "session %0d host lookup %0b len %0d sum %h, expected len %0d sum %h",
          s,
          found,
          len,
          psum,
          seg.data.size(),
          seg.psum
      );
    checks++;
    current = $sformatf("host segment of session %0d, %0d bytes", s, seg.data.size());
    if (reset_early) begin
      // reset between the lookup and the payload stream
      session_reset(s);
      repeat (60) @(negedge clk);
      seg_start();
      stream_and_check(handle, seg.data);
      txe(s, TXE_HOST, snd_nxt[s], 1'b1);
      return;
    end
    seg_start();
    stream_and_check(handle, seg.data, -1, '0, reset_late ? (seg.data.size() - 1) / 8 : 0,
                     reset_mid ? s : -1);
    seg.seq = snd_nxt[s];
    txe(s, TXE_HOST, seg.seq, 1'b1);
    // The host event waits behind a list update in progress, so the old head can stay offered
    // for three more cycles. The scheduler holds the session off for longer.
    repeat (3) @(negedge clk);
    if (reset_mid) return;
    void'(pending[s].pop_front());
    sent[s].push_back(seg);
    snd_nxt[s] += seg.data.size();
    stat_host++;
  endtask

  // RETRANSMISSION of the first unacknowledged segment
  task automatic retransmit(int s, int ack_session = -1, logic [31:0] ack_value = '0,
                            bit reset_mid = 1'b0);
    bit found;
    logic [31:0] seq;
    int len;
    logic [15:0] psum;
    logic [7:0] flags;
    logic [10:0] handle;
    segment_t seg;
    lookup(s, 1'b1, found, seq, len, psum, flags, handle);
    if (sent[s].size() == 0) begin
      if (found) $error("session %0d retransmission found a segment, model has none", s);
      return;
    end
    seg = sent[s][0];
    if (!found || seq !== seg.seq || len != seg.data.size() || psum !== seg.psum)
      $error(
          "session %0d retransmission %0b seq %h len %0d sum %h, expected seq %h len %0d sum %h",
          s,
          found,
          seq,
          len,
          psum,
          seg.seq,
          seg.data.size(),
          seg.psum
      );
    checks++;
    if (seg.seq + 32'(seg.data.size()) < seg.seq) stat_wrap++;
    current = $sformatf("retransmission of session %0d, %0d bytes", s, seg.data.size());
    seg_start();
    if (reset_mid) stream_and_check(handle, seg.data, -1, '0, 0, s);
    else stream_and_check(handle, seg.data, ack_session, ack_value);
    txe(s, TXE_RETX, seg.seq, 1'b1);
    stat_retx++;
  endtask

  // ORDER: credit, frame on the patch point, decision
  task automatic send_order(int s, int len, bit abort, int reset_word = -1);
    int pos = $urandom_range(54, 70);
    int words = (pos + len + 7) / 8;
    int count = blocks_of(len);
    int abort_word = $urandom_range(0, words - 1);
    segment_t seg;
    byte unsigned frame_bytes[];
    seg.data.delete();
    for (int i = 0; i < len; i++) seg.data.push_back(8'($urandom()));
    seg.flags = 8'h18;
    seg.psum = sum_of(seg.data);
    frame_bytes = new[words * 8];
    foreach (frame_bytes[i]) frame_bytes[i] = 8'($urandom());
    for (int i = 0; i < len; i++) frame_bytes[pos+i] = seg.data[i];

    ord_rsv_req   <= 1'b1;
    ord_rsv_count <= 2'(count);
    @(posedge clk);
    while (!rtb_rsv_ok) @(posedge clk);
    @(negedge clk);
    ord_rsv_req <= 1'b0;
    repeat ($urandom_range(2, 6)) @(negedge clk);

    for (int w = 0; w < words; w++) begin
      pt_valid <= 1'b1;
      pt_first <= w == 0;
      pt_last <= w == words - 1;
      pt_copy <= 1'b1;
      pt_payload_pos <= 7'(pos);
      pt_payload_len <= 9'(len);
      pt_session <= 6'(s);
      pt_payload_sum <= seg.psum;
      pt_abort <= abort && w == abort_word;
      for (int i = 0; i < 8; i++) pt_data[i*8+:8] <= frame_bytes[w*8+i];
      eng_reset_stb <= w == reset_word;
      eng_reset_session <= 6'(s);
      @(negedge clk);
      if (w == reset_word) model_session_reset(s, $realtime - 1.28);
      if (abort && w == abort_word) break;
    end
    pt_valid <= 1'b0;
    pt_first <= 1'b0;
    pt_last  <= 1'b0;
    pt_abort <= 1'b0;
    eng_reset_stb <= 1'b0;
    seg.seq = snd_nxt[s];
    txe(s, TXE_ORDER, seg.seq, !abort);
    if (abort) begin
      repeat (2) @(negedge clk);
      ord_rsv_release <= 1'b1;
      ord_rsv_release_count <= 4'(count);
      @(negedge clk);
      ord_rsv_release <= 1'b0;
      stat_abort++;
    end else if (reset_word < 0) begin
      sent[s].push_back(seg);
      snd_nxt[s] += len;
      stat_order++;
    end
    repeat (4) @(negedge clk);
  endtask

  // Order frames two idle cycles apart, each event on the second cycle after its last word,
  // so that a frame starts while the rows of the one before it are still being written.
  // A frame of the pair with abort set ends on its second word.
  task automatic back_to_back_orders(int s, int frames, bit abort_second);
    int count[$];
    for (int f = 0; f < frames; f++) begin
      int len = $urandom_range(1, 256);
      int pos = $urandom_range(54, 70);
      int words = (pos + len + 7) / 8;
      bit abort = abort_second && f % 2 == 1;
      segment_t seg;
      byte unsigned frame_bytes[];
      seg.data.delete();
      for (int i = 0; i < len; i++) seg.data.push_back(8'($urandom()));
      seg.flags = 8'h18;
      seg.psum = sum_of(seg.data);
      seg.seq = snd_nxt[s];
      frame_bytes = new[words * 8];
      foreach (frame_bytes[i]) frame_bytes[i] = 8'($urandom());
      for (int i = 0; i < len; i++) frame_bytes[pos+i] = seg.data[i];
      count.push_back(blocks_of(len));

      ord_rsv_req   <= 1'b1;
      ord_rsv_count <= 2'(blocks_of(len));
      @(posedge clk);
      while (!rtb_rsv_ok) @(posedge clk);
      @(negedge clk);
      ord_rsv_req <= 1'b0;

      for (int w = 0; w < words; w++) begin
        pt_valid <= 1'b1;
        pt_first <= w == 0;
        pt_last <= w == words - 1;
        pt_copy <= 1'b1;
        pt_payload_pos <= 7'(pos);
        pt_payload_len <= 9'(len);
        pt_session <= 6'(s);
        pt_payload_sum <= seg.psum;
        pt_abort <= abort && w == 1;
        for (int i = 0; i < 8; i++) pt_data[i*8+:8] <= frame_bytes[w*8+i];
        @(negedge clk);
        if (abort && w == 1) break;
      end
      pt_valid <= 1'b0;
      pt_first <= 1'b0;
      pt_last  <= 1'b0;
      pt_abort <= 1'b0;
      fork
        begin
          @(negedge clk);
          txe(s, TXE_ORDER, seg.seq, !abort);
        end
      join_none
      if (abort) begin
        stat_abort++;
      end else begin
        sent[s].push_back(seg);
        snd_nxt[s] += len;
        stat_order++;
      end
      @(negedge clk);
    end
    repeat (4) @(negedge clk);

    // credits of the aborted frames go back, one per cycle
    // The strobe is dropped once after the loop, because Verilator lost a raise that met a
    // drop on the same edge and left the credits held.
    for (int f = 1; abort_second && f < frames; f += 2) begin
      ord_rsv_release <= 1'b1;
      ord_rsv_release_count <= 4'(count[f]);
      @(negedge clk);
    end
    ord_rsv_release <= 1'b0;
  endtask

  // An order frame aborted on its first word has no copy. Its event comes two cycles after
  // the event of the frame before it, while resets of three other sessions keep the list
  // sequencer from taking that event, and both later retransmissions must carry their own SEQ.
  task automatic abort_behind_case();
    int first = 29;
    int aborted = 30;
    int last = 31;
    int reset_sessions[3] = '{60, 61, 62};
    int len = 200;
    int pos = 60;
    int words = (pos + len + 7) / 8;
    segment_t seg;

    seg.data.delete();
    for (int i = 0; i < len; i++) seg.data.push_back(8'($urandom()));
    seg.flags = 8'h18;
    seg.psum = sum_of(seg.data);
    seg.seq = snd_nxt[first];

    // credit for the first order and for the aborted one
    for (int i = 0; i < 2; i++) begin
      ord_rsv_req   <= 1'b1;
      ord_rsv_count <= 2'(blocks_of(len));
      @(posedge clk);
      while (!rtb_rsv_ok) @(posedge clk);
      @(negedge clk);
      ord_rsv_req <= 1'b0;
      @(negedge clk);
    end

    // first order, then its decision cycle
    for (int w = 0; w < words; w++) begin
      pt_valid <= 1'b1;
      pt_first <= w == 0;
      pt_last <= w == words - 1;
      pt_copy <= 1'b1;
      pt_payload_pos <= 7'(pos);
      pt_payload_len <= 9'(len);
      pt_session <= 6'(first);
      pt_payload_sum <= seg.psum;
      for (int i = 0; i < 8; i++) pt_data[i*8+:8] <= (pos <= w * 8 + i && w * 8 + i < pos + len)
          ? seg.data[w*8+i-pos] : 8'($urandom());
      @(negedge clk);
    end
    pt_valid <= 1'b0;
    pt_first <= 1'b0;
    pt_last  <= 1'b0;
    @(negedge clk);

    // its event, the aborted first word and that frame's event, with a reset on each cycle
    bld_txe_valid <= 1'b1;
    bld_txe_session <= 6'(first);
    bld_txe_kind <= TXE_ORDER;
    bld_txe_flags <= 8'h18;
    bld_txe_seq <= seg.seq;
    bld_txe_good <= 1'b1;
    eng_reset_stb <= 1'b1;
    eng_reset_session <= 6'(reset_sessions[0]);
    @(negedge clk);
    model_session_reset(reset_sessions[0], $realtime - 1.28);
    bld_txe_valid <= 1'b0;
    pt_valid <= 1'b1;
    pt_first <= 1'b1;
    pt_abort <= 1'b1;
    pt_session <= 6'(aborted);
    eng_reset_session <= 6'(reset_sessions[1]);
    @(negedge clk);
    model_session_reset(reset_sessions[1], $realtime - 1.28);
    pt_valid <= 1'b0;
    pt_first <= 1'b0;
    pt_abort <= 1'b0;
    bld_txe_valid <= 1'b1;
    bld_txe_session <= 6'(aborted);
    bld_txe_seq <= snd_nxt[aborted];
    bld_txe_good <= 1'b0;
    eng_reset_session <= 6'(reset_sessions[2]);
    if (dut.u_events.order_evt_reg !== 1'b1 || dut.do_order !== 1'b0)
      $error("the first order's event was taken before the aborted frame's event came");
    checks++;
    @(negedge clk);
    model_session_reset(reset_sessions[2], $realtime - 1.28);
    bld_txe_valid <= 1'b0;
    eng_reset_stb <= 1'b0;
    sent[first].push_back(seg);
    snd_nxt[first] += len;
    stat_order++;
    stat_abort++;
    repeat (2) @(negedge clk);
    ord_rsv_release <= 1'b1;
    ord_rsv_release_count <= 4'(blocks_of(len));
    @(negedge clk);
    ord_rsv_release <= 1'b0;

    // a later order of a third session, then every segment retransmitted
    send_order(last, 90, 1'b0);
    foreach (reset_sessions[i]) reopen(reset_sessions[i]);
    settle();
    check_blocks("after an order aborted on its first word");
    retransmit(first);
    retransmit(last);
  endtask

  // Waits until a DMA header has waited for ready for a while.
  task automatic wait_dma_held();
    int cycles = 0;
    while (dma_header_wait < 200) begin
      @(negedge clk);
      if (++cycles > 100000) $fatal(1, "the DMA never waits for blocks");
    end
  endtask

  // Waits until the DMA queue is empty and the design has caught up.
  task automatic settle(int cycles = 60);
    while (dma_jobs.size() != 0) @(negedge clk);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic check_blocks(string when);
    int expected = BLOCKS - model_blocks();
    if (dut.u_free.free_reg != expected)
      $error("%s: %0d free blocks, model expects %0d", when, dut.u_free.free_reg, expected);
    for (int s = 0; s < SESSIONS; s++) begin
      if (rtb_host_pending[s] !== (pending[s].size() != 0))
        $error("%s: session %0d host pending flag %b", when, s, rtb_host_pending[s]);
      if (rtb_host_behind[s] !== (pending[s].size() > 1))
        $error("%s: session %0d flag of a segment behind the head %b with %0d pending", when, s,
               rtb_host_behind[s], pending[s].size());
    end
    checks++;
  endtask

  task automatic ack_all(int s);
    if (snd_una[s] != snd_nxt[s]) ack(s, snd_nxt[s]);
  endtask

  // Sends what the store offers and acknowledges every session, with ACKs of neighbouring
  // sessions on consecutive cycles. The ACK valid is written at most once a cycle, because
  // of two such writes from a loop Verilator keeps the first.
  task automatic send_and_ack_all();
    bit acked = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (acked && pending[s].size() > 0 && rtb_host_pending[s]) begin
        eng_una_valid <= 1'b0;
        acked = 1'b0;
      end
      while (pending[s].size() > 0 && rtb_host_pending[s]) send_host(s);
      if (snd_una[s] != snd_nxt[s]) begin
        offer_ack(s, snd_nxt[s]);
        @(negedge clk);
        acked = 1'b1;
      end
    end
    if (acked) eng_una_valid <= 1'b0;
  endtask

  // SCENARIOS
  task automatic mixed_traffic(int rounds, bit resets = 1'b0);
    for (int r = 0; r < rounds; r++) begin
      int s = $urandom_range(0, 15);
      case ($urandom_range(
          0, 9
      ))
        0: queue_host(s, $urandom_range(1, 1460));
        1: if ($urandom_range(0, 3) == 0) queue_host_error(s, $urandom_range(1, 1460));
           else queue_host(s, $urandom_range(1, 1460));
        2, 3: send_host(s);
        4: send_order(s, $urandom_range(1, 256), 1'b0);
        5: send_order(s, $urandom_range(1, 256), 1'b1);
        6: retransmit(s);
        7:
        if (sent[s].size() > 0)
          ack(s, sent[s][0].seq + 32'($urandom_range(0, sent[s][0].data.size())));
        8: begin
          ack_all(s);
          repeat (30) @(negedge clk);
        end
        default:
        if (resets && $urandom_range(0, 1) == 0) begin
          session_reset(s);
          repeat ($urandom_range(0, 3)) @(negedge clk);
          reopen(s);
        end else repeat ($urandom_range(1, 20)) @(negedge clk);
      endcase
      // the retransmission lookup must not race a release in flight
      repeat (30) @(negedge clk);
    end
  endtask

  // The store is full and the DMA waits for blocks when an ACK for a segment arrives in
  // the middle of its retransmission. The reserve is cleared so that a released block
  // goes straight back to the DMA.
  // Fills the store with host segments until 30 more wait in the DMA for blocks, with the
  // reserve cleared so that a released block goes straight back to the DMA.
  task automatic fill_store(int wait_len = 128);
    int free_blocks;
    cfg_order_reserve <= 12'd0;
    settle();
    free_blocks = BLOCKS - model_blocks();
    for (int i = 0; i < free_blocks / 12; i++) queue_host(48 + i % 8, 1460);
    for (int i = 0; i < free_blocks % 12; i++) queue_host(56 + i % 8, 128);
    for (int i = 0; i < 30; i++) queue_host(56 + i % 8, wait_len);
    wait_dma_held();
    if (dma_jobs.size() != 30 || dma_seg_ready) $error("the DMA is not waiting for blocks");
    check_blocks("store full");
    stat_dma_wait += dma_jobs.size();
  endtask

  task automatic pin_case();
    int pinned = 11;
    logic [31:0] end_seq;

    queue_host(pinned, 1460);
    queue_host(pinned, 700);
    while (pending[pinned].size() < 2) @(negedge clk);
    repeat (10) @(negedge clk);
    send_host(pinned);
    send_host(pinned);
    fill_store();

    end_seq = sent[pinned][0].seq + 32'(sent[pinned][0].data.size());
    retransmit(pinned, pinned, end_seq);
    stat_pin++;
    repeat (40) @(negedge clk);
    retransmit(pinned);

    send_and_ack_all();
    cfg_order_reserve <= 12'(RESERVE);
    drain();
  endtask

  // A second retransmission is prepared while the first streams, and the ACK that covers the
  // first arrives in that window. The second is of another session, or of the same one, when
  // it waits to start until the blocks freed by a wrong release would have been refilled.
  task automatic overlap_case(bit same_session);
    int first = same_session ? 14 : 12;
    int second = same_session ? 14 : 13;
    bit found;
    logic [31:0] seq;
    int len;
    logic [15:0] psum;
    logic [7:0] flags;
    logic [10:0] handle_first;
    logic [10:0] handle_second;
    segment_t seg_first;
    segment_t seg_second;
    logic [31:0] end_seq;

    queue_host(first, 1460);
    queue_host(first, 600);
    if (!same_session) queue_host(second, 1200);
    wait_pending(first, 2);
    if (!same_session) wait_pending(second, 1);
    send_host(first);
    send_host(first);
    if (!same_session) send_host(second);
    fill_store(same_session ? 128 : 1460);

    seg_first = sent[first][0];
    seg_second = sent[second][0];
    end_seq = seg_first.seq + 32'(seg_first.data.size());
    lookup(first, 1'b1, found, seq, len, psum, flags, handle_first);
    if (!found || seq !== seg_first.seq || len != seg_first.data.size())
      $error("session %0d first retransmission lookup %0b seq %h len %0d", first, found, seq, len);
    seg_start();
    current = $sformatf("retransmission of session %0d with another one prepared", first);
    fork
      stream_and_check(handle_first, seg_first.data, first, end_seq, 12);
      begin
        repeat (4) @(negedge clk);
        lookup(second, 1'b1, found, seq, len, psum, flags, handle_second);
        if (!found || seq !== seg_second.seq || len != seg_second.data.size())
          $error("session %0d second retransmission lookup %0b seq %h len %0d", second, found,
                 seq, len);
      end
    join
    txe(first, TXE_RETX, seg_first.seq, 1'b1);
    stat_retx++;

    repeat (100) @(negedge clk);
    seg_start();
    current = $sformatf("prepared retransmission of session %0d", second);
    stream_and_check(handle_second, seg_second.data);
    txe(second, TXE_RETX, seg_second.seq, 1'b1);
    stat_retx++;
    stat_overlap++;

    send_and_ack_all();
    cfg_order_reserve <= 12'(RESERVE);
    drain();
  endtask

  // A retransmission aborted early keeps streaming, and the ACK that covers it arrives during
  // that stream. The blocks must stay out of the DMA's reach until the stream ends.
  task automatic aborted_stream_case();
    int s = 15;
    bit found;
    logic [31:0] seq;
    int len;
    logic [15:0] psum;
    logic [7:0] flags;
    logic [10:0] handle;
    segment_t seg;
    logic [31:0] end_seq;

    queue_host(s, 1460);
    wait_pending(s, 1);
    send_host(s);
    fill_store(1460);

    seg = sent[s][0];
    end_seq = seg.seq + 32'(seg.data.size());
    lookup(s, 1'b1, found, seq, len, psum, flags, handle);
    if (!found || seq !== seg.seq) $error("session %0d retransmission lookup %0b seq %h", s, found, seq);
    seg_start();
    current = $sformatf("stream of an aborted retransmission of session %0d", s);
    fork
      stream_and_check(handle, seg.data, s, end_seq, 12);
      begin
        repeat (8) @(negedge clk);
        txe(s, TXE_RETX, seg.seq, 1'b0);
      end
    join
    stat_abort++;
    stat_stream_hold++;

    send_and_ack_all();
    cfg_order_reserve <= 12'(RESERVE);
    drain();
  endtask

  // Prepared frames that are cancelled: a host frame of a session that is then reset, and a
  // retransmission whose segment is acknowledged before it starts.
  task automatic cancel_cases();
    int s = 29;
    bit found;
    logic [31:0] seq;
    int len;
    logic [15:0] psum;
    logic [7:0] flags;
    logic [10:0] handle;

    queue_host(s, 1000);
    queue_host(s, 300);
    wait_pending(s, 2);
    lookup(s, 1'b0, found, seq, len, psum, flags, handle);
    if (!found) $error("session %0d host lookup found nothing", s);
    session_reset(s);
    repeat (2) @(negedge clk);
    seg_cancel();
    settle(200);
    if (dut.u_lists.flush_valid_reg !== 1'b0) $error("the release after the reset of session %0d stalls", s);
    check_blocks("after a reset with a prepared host frame");
    stat_cancel++;

    // the session is opened again and used at once
    reopen(s);
    queue_host(s, 500);
    queue_host(s, 200);
    wait_pending(s, 2);
    send_host(s);
    retransmit(s);
    send_host(s);
    ack_all(s);
    settle(100);
    check_blocks("after the reset session is used again");

    queue_host(s, 700);
    wait_pending(s, 1);
    send_host(s);
    lookup(s, 1'b1, found, seq, len, psum, flags, handle);
    if (!found) $error("session %0d retransmission lookup found nothing", s);
    ack_all(s);
    repeat (5) @(negedge clk);
    seg_cancel();
    settle(100);
    check_blocks("after a cancelled retransmission");
    stat_cancel++;
  endtask

  // A session reset while a lookup of that session is in flight, on each edge from the request
  // to the answer: the answer is not found, nothing stays pinned and the session is used again.
  // Then a prepared host frame that never starts must not hold back the session's releases.
  task automatic lookup_reset_cases();
    int s = 30;
    bit found;
    logic [31:0] seq;
    int len;
    logic [15:0] psum;
    logic [7:0] flags;
    logic [10:0] handle;

    for (int delay = 0; delay < 4; delay++) begin
      queue_host(s, 400);
      wait_pending(s, 1);
      send_host(s);
      queue_host(s, 300);
      wait_pending(s, 1);
      fork
        lookup(s, delay % 2, found, seq, len, psum, flags, handle);
        begin
          @(negedge clk);
          repeat (delay) @(negedge clk);
          session_reset(s);
        end
      join
      if (found) $error("lookup of session %0d found a segment after its reset (delay %0d)", s, delay);
      checks++;
      settle(200);
      check_blocks($sformatf("after a reset during a lookup, delay %0d", delay));
      reopen(s);
    end
    stat_lookup_reset++;

    // a prepared host frame of the session waits while its sent segments are acknowledged
    queue_host(s, 800);
    wait_pending(s, 1);
    send_host(s);
    queue_host(s, 500);
    wait_pending(s, 1);
    lookup(s, 1'b0, found, seq, len, psum, flags, handle);
    if (!found) $error("session %0d host lookup found nothing", s);
    ack_all(s);
    settle(100);
    check_blocks("sent segments acknowledged beside a prepared host frame");
    seg_cancel();
    send_host(s);
    ack_all(s);
    settle(100);
    check_blocks("after the prepared host frame was cancelled and sent");
  endtask

  // Host segments fill the store up to the reserve, then orders on other sessions still
  // get their credit.
  task automatic reserve_case();
    int orders_before;
    for (int i = 0; i < 95; i++) queue_host(40 + i % 8, 1460);
    wait_dma_held();
    if (dma_jobs.size() == 0 || dma_seg_ready) $error("the DMA is not waiting at the reserve");
    if (BLOCKS - model_blocks() < RESERVE || BLOCKS - model_blocks() >= RESERVE + 12)
      $error(
          "%0d blocks free with the DMA held, expected the reserve plus less than a segment",
          BLOCKS - model_blocks()
      );
    check_blocks("DMA held at the reserve");
    stat_dma_wait += dma_jobs.size();

    orders_before = stat_order;
    for (int i = 0; i < 6; i++) send_order(i, 256, 1'b0);
    if (stat_order != orders_before + 6) $error("orders refused while the reserve was free");
    for (int i = 0; i < 6; i++) retransmit(i);
  endtask

  // A retransmission whose sequence range crosses 2^32.
  task automatic wrap_case();
    int s = 19;
    int crossing;
    for (int i = 0; i < 3; i++) queue_host(s, 1460);
    while (pending[s].size() < 3) @(negedge clk);
    repeat (20) @(negedge clk);
    for (int i = 0; i < 3; i++) send_host(s);
    // acknowledge up to the segment that crosses 2^32
    crossing = -1;
    for (int i = 0; i < 3; i++)
      if (crossing < 0 && sent[s][i].seq + 32'd1460 < sent[s][i].seq) crossing = i;
    if (crossing < 0) $error("wrap case did not cross 2^32");
    else if (crossing > 0) ack(s, sent[s][crossing].seq);
    repeat (60) @(negedge clk);
    retransmit(s);
    ack(s, sent[s][0].seq + 32'd1000);
    repeat (60) @(negedge clk);
    retransmit(s);
    check_blocks("after the wrap case");
  endtask

  // Waits until the DMA has delivered every queued segment of a session.
  task automatic wait_pending(int s, int count);
    int cycles = 0;
    while (pending[s].size() < count) begin
      @(negedge clk);
      if (++cycles > 20000) $fatal(1, "session %0d never gets %0d pending segments", s, count);
    end
    repeat (10) @(negedge clk);
  endtask

  // Fills a session with sent and pending segments and an order.
  task automatic load_session(int s, int sent_count, int pending_count);
    for (int i = 0; i < sent_count; i++) queue_host(s, $urandom_range(100, 1460));
    wait_pending(s, sent_count);
    for (int i = 0; i < sent_count; i++) send_host(s);
    send_order(s, $urandom_range(1, 256), 1'b0);
    for (int i = 0; i < pending_count; i++) queue_host(s, $urandom_range(1, 1460));
    wait_pending(s, pending_count);
  endtask

  task automatic reset_cases();
    int s;

    // sent and pending segments
    s = 21;
    load_session(s, 3, 3);
    session_reset(s);
    if (rtb_host_pending[s]) $error("session %0d still has host segments after its reset", s);
    checks++;
    settle(200);
    check_blocks("after a reset with segments sent and pending");

    // during a retransmission stream and during a host segment stream
    s = 22;
    load_session(s, 2, 1);
    retransmit(s, -1, '0, 1'b1);
    settle(200);
    check_blocks("after a reset during a retransmission");
    s = 23;
    load_session(s, 1, 2);
    send_host(s, 1'b1);
    settle(200);
    check_blocks("after a reset during a host segment");
    load_session(s, 1, 2);
    send_host(s, 1'b1, 1'b1);
    settle(200);
    check_blocks("after a reset on the last word of a host segment");
    load_session(s, 1, 2);
    send_host(s, 1'b0, 1'b0, 1'b1);
    settle(200);
    check_blocks("after a reset between a lookup and its stream");
    retransmit(s);

    // during a DMA transfer of the session
    s = 24;
    queue_host(s, 1460);
    while (!(dma_dat_valid && dma_seg_session == 6'(s))) @(negedge clk);
    session_reset(s);
    settle(200);
    check_blocks("after a reset during a DMA transfer");

    // during an order frame, which ends good or aborted
    s = 25;
    load_session(s, 1, 0);
    send_order(s, 200, 1'b0, 3);
    settle(200);
    check_blocks("after a reset during a good order frame");
    retransmit(s);
    load_session(s, 1, 1);
    send_order(s, 200, 1'b1, 1);
    settle(200);
    check_blocks("after a reset during an order frame");

    // two sessions reset on consecutive edges
    load_session(27, 2, 2);
    load_session(28, 2, 2);
    eng_reset_stb <= 1'b1;
    eng_reset_session <= 6'd27;
    @(negedge clk);
    model_session_reset(27, $realtime - 1.28);
    eng_reset_session <= 6'd28;
    @(negedge clk);
    model_session_reset(28, $realtime - 1.28);
    eng_reset_stb <= 1'b0;
    settle(300);
    check_blocks("after resets on consecutive edges");

    // a long release, with the session opened again and sending at once
    s = 26;
    load_session(s, 12, 12);
    session_reset(s);
    reopen(s);
    queue_host(s, 600);
    queue_host(s, 90);
    wait_pending(s, 2);
    if (dut.u_lists.flush_valid_reg !== 1'b1) $error("the release ended before the reopened session sent");
    send_host(s);
    send_order(s, 128, 1'b0);
    retransmit(s);
    ack(s, sent[s][0].seq + 32'(sent[s][0].data.size()));
    repeat (60) @(negedge clk);
    retransmit(s);
    send_host(s);
    settle(600);
    check_blocks("after a reopen during the release");
    ack_all(s);
    settle(100);
    check_blocks("after the reopened session is acknowledged");
  endtask

  // The DMA is reset while it delivers a segment's payload. The cut segment must give back its
  // blocks and bookings, and the next segment must be stored.
  task automatic dma_cut_case();
    int waited = 0;
    queue_host(4, 1200);
    while (!(dma_dat_valid && dma_dat_ready && dut.u_dma_in.taken_reg >= 4'd3)) begin
      @(negedge clk);
      if (++waited > 20000) $fatal(1, "the cut segment never streams");
    end
    rst_bus = 1'b1;
    repeat (4) @(negedge clk);
    dma_jobs.delete();
    @(negedge clk);
    rst_bus = 1'b0;
    @(negedge clk);
    queue_host(4, 700);
    settle();
    if (dut.u_free.booked_reg != 0) $error("%0d blocks still booked after a DMA reset", dut.u_free.booked_reg);
    checks++;
    check_blocks("after a DMA reset in mid-segment");
    drain();
  endtask

  // SEGMENTS BEHIND THE HEAD
  // The throttle counts a session's queued host segments that are not prepared from
  // rtb_host_behind, and from rtb_host_pending only where the scheduler does not serve the head.
  // The scheduler serves the head from its lookup until the pending flag falls after its event.
  task automatic expect_behind(int s, bit expected, string when);
    if (rtb_host_behind[s] !== expected)
      $error("%s: session %0d flag of a segment behind the head %b, expected %b", when, s,
             rtb_host_behind[s], expected);
    checks++;
  endtask

  // Sends the head of session s with the others queued behind it and checks, on every cycle
  // from the lookup until the new head is offered, that a queued segment is seen exactly when
  // the model has one besides the head.
  task automatic send_head_watched(int s);
    bit found;
    logic [31:0] seq;
    int len;
    logic [15:0] psum;
    logic [7:0] flags;
    logic [10:0] handle;
    segment_t seg;
    int others;
    bit head_left = 1'b0;

    sch_host_session <= 6'(s);
    @(negedge clk);
    seg = pending[s][0];
    others = pending[s].size() - 1;
    if (!rtb_host_pending[s]) $error("session %0d head not offered", s);
    expect_behind(s, others > 0, "head offered");
    lookup(s, 1'b0, found, seq, len, psum, flags, handle);
    if (!found || len != seg.data.size() || psum !== seg.psum)
      $error("session %0d host lookup %0b len %0d, expected len %0d", s, found, len,
             seg.data.size());
    expect_behind(s, others > 0, "head prepared");
    seg_start();
    expect_behind(s, others > 0, "head started");
    current = $sformatf("watched host segment of session %0d, %0d bytes", s, seg.data.size());
    stream_and_check(handle, seg.data);
    expect_behind(s, others > 0, "head streamed");
    seg.seq = snd_nxt[s];
    txe(s, TXE_HOST, seg.seq, 1'b1);

    for (int c = 0; c < 12; c++) begin
      bit seen;
      if (!rtb_host_pending[s]) head_left = 1'b1;
      seen = rtb_host_behind[s] || (head_left && rtb_host_pending[s]);
      if (seen !== (others > 0))
        $error("session %0d cycle %0d after the head's event: queued segment seen %b with %0d behind",
               s, c, seen, others);
      checks++;
      @(negedge clk);
    end
    if (!head_left) $error("session %0d head still offered 12 cycles after its event", s);
    if (rtb_host_pending[s] !== (others > 0)) $error("session %0d new head not offered", s);
    expect_behind(s, others > 1, "new head offered");

    void'(pending[s].pop_front());
    sent[s].push_back(seg);
    snd_nxt[s] += seg.data.size();
    stat_host++;
    stat_behind++;
  endtask

  // Segments behind a served head, a segment appended while the only one is prepared, and a
  // session reset with segments behind its prepared head.
  task automatic behind_case();
    int s = 35;
    bit found;
    logic [31:0] seq;
    int len;
    logic [15:0] psum;
    logic [7:0] flags;
    logic [10:0] handle;

    settle();
    queue_host(s, 400);
    queue_host(s, 1300);
    queue_host(s, 90);
    wait_pending(s, 3);
    expect_behind(s, 1'b1, "three segments pending");
    repeat (3) send_head_watched(s);
    expect_behind(s, 1'b0, "list emptied");

    // a segment appended behind a prepared head
    queue_host(s, 600);
    wait_pending(s, 1);
    lookup(s, 1'b0, found, seq, len, psum, flags, handle);
    if (!found) $error("session %0d host lookup found nothing", s);
    expect_behind(s, 1'b0, "one segment prepared");
    queue_host(s, 300);
    wait_pending(s, 2);
    expect_behind(s, 1'b1, "segment appended behind the prepared head");
    seg_cancel();
    repeat (2) @(negedge clk);
    expect_behind(s, 1'b1, "prepared head cancelled");
    repeat (2) send_head_watched(s);

    // a flush with segments behind the prepared head
    queue_host(s, 500);
    queue_host(s, 700);
    wait_pending(s, 2);
    lookup(s, 1'b0, found, seq, len, psum, flags, handle);
    if (!found) $error("session %0d host lookup found nothing", s);
    expect_behind(s, 1'b1, "second segment behind the prepared head");
    session_reset(s);
    expect_behind(s, 1'b0, "edge after the session reset");
    seg_cancel();
    settle(200);
    check_blocks("after a reset with segments behind the prepared head");
    reopen(s);
    queue_host(s, 200);
    wait_pending(s, 1);
    expect_behind(s, 1'b0, "first segment after the reopen");
    send_head_watched(s);
    ack_all(s);
    settle(100);
    check_blocks("after the segments behind the head");
  endtask

  task automatic drain();
    int rounds = 0;
    dma_stop = 0;
    do begin
      send_and_ack_all();
      repeat (100) @(negedge clk);
      rounds++;
      if (rounds > 200)
        $fatal(1, "store does not drain: %0d jobs, %0d blocks", dma_jobs.size(), model_blocks());
    end while (dma_jobs.size() != 0 || model_blocks() != 0);
    // released blocks go back one every other cycle
    settle(2 * BLOCKS);
    check_blocks("drained");
  endtask

  initial begin
    model_reset();
    fork
      dma_thread();
    join_none
    repeat (5) @(negedge clk);
    // a segment offered on the first cycle after reset
    queue_host(2, 300);
    rst = 1'b0;

    if ($test$plusargs("ABORT_BEHIND")) begin
      abort_behind_case();
      drain();
      $display("PASS tb_mst_rtx_buf abort behind: %0d checks", checks);
      $finish;
    end

    mixed_traffic(400);
    settle();
    check_blocks("after mixed traffic");

    back_to_back_orders(9, 12, 1'b0);
    back_to_back_orders(10, 12, 1'b1);
    settle();
    check_blocks("after back-to-back orders");
    retransmit(9);
    retransmit(10);
    abort_behind_case();

    wrap_case();
    pin_case();
    overlap_case(1'b0);
    overlap_case(1'b1);
    aborted_stream_case();
    reserve_case();
    drain();
    reset_cases();
    cancel_cases();
    lookup_reset_cases();
    mixed_traffic(300, 1'b1);
    drain();

    // DMA reset in the middle of a host segment's payload
    dma_cut_case();

    // reset in mid-traffic, then the same checks again
    queue_host(5, 1000);
    queue_host(6, 200);
    repeat (20) @(negedge clk);
    rst = 1'b1;
    repeat (3) @(negedge clk);
    dma_jobs.delete();
    model_reset();
    dma_blocks_done = 0;
    queue_host(7, 500);
    rst = 1'b0;
    mixed_traffic(80);
    drain();

    behind_case();
    drain();

    if (stat_host < 50 || stat_order < 20 || stat_abort < 5 || stat_retx < 20 || stat_pin < 1
        || stat_overlap < 2 || stat_cancel < 2 || stat_stream_hold < 1 || stat_lookup_reset < 1
        || stat_reset < 20 || stat_dma_dropped < 1 || stat_dma_error < 1 || stat_behind < 6)
      $error("too little traffic");
    $display(
        "PASS tb_mst_rtx_buf: %0d checks, %0d host, %0d orders, %0d aborted, %0d retransmissions (%0d across the wrap), %0d pinned, %0d overlapped, %0d cancelled, %0d DMA segments held at the reserve, %0d session resets, %0d DMA segments dropped, %0d with a read error",
        checks, stat_host, stat_order, stat_abort, stat_retx, stat_wrap, stat_pin, stat_overlap,
        stat_cancel, stat_dma_wait, stat_reset, stat_dma_dropped, stat_dma_error);
    $finish;
  end

  // DMA RESET EDGES
  // The real DMA is reset with either reset, so it drops its segment on the first reset edge. The
  // driver counts reset edges instead of sampling rst on the falling edges, where the test may
  // change it in the same time step. These blocks come last so that the processes above keep
  // their random streams.
  always @(posedge clk) begin
    if (rst || rst_bus) dma_resets++;
  end

  // DMA PROTOCOL
  // The real DMA sends payload beats only for a header that was taken after the last reset edge.
  bit dma_open = 0;
  always @(posedge clk) begin
    if (!rst && !rst_bus && dma_dat_valid && !dma_open)
      $error("the DMA driver offers a beat with no segment open");
    if (rst || rst_bus) dma_open <= 1'b0;
    else if (dma_seg_valid && dma_seg_ready) dma_open <= 1'b1;
    else if (dma_dat_valid && dma_dat_ready && dma_dat_last) dma_open <= 1'b0;
  end

endmodule
