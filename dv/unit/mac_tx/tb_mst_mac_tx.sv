// Unit test of the transmit MAC against a byte-level reference of the wire.
`timescale 1ns / 1ps

module tb_mst_mac_tx;

  localparam integer WATCHDOG_CYCLES = 400000;
  localparam byte IDLE = 8'h07;
  localparam byte START = 8'hfb;
  localparam byte TERM = 8'hfd;
  localparam byte ERROR = 8'hfe;
  localparam integer MIN_FRAME = 60;
  localparam integer IPG = 12;

  reg            clk = 1'b0;
  reg            rst = 1'b1;
  reg            s_tx_valid = 1'b0;
  reg     [63:0] s_tx_data = '0;
  reg     [ 7:0] s_tx_keep = '0;
  reg            s_tx_first = 1'b0;
  reg            s_tx_last = 1'b0;
  reg            s_tx_lane4 = 1'b0;
  reg            s_tx_abort = 1'b0;
  wire    [63:0] m_mii_tx_data;
  wire    [ 7:0] m_mii_tx_ctrl;
  wire           mtx_link_ready;
  wire           mtx_next_lane4;
  wire           mtx_sof_stb;
  wire           mtx_eof_stb;
  wire           mtx_eof_good;

  integer        cycle = 0;
  integer        checks = 0;

  always #1.28 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  mst_mac_tx u_dut (
      .clk           (clk),
      .rst           (rst),
      .s_tx_valid    (s_tx_valid),
      .s_tx_data     (s_tx_data),
      .s_tx_keep     (s_tx_keep),
      .s_tx_first    (s_tx_first),
      .s_tx_last     (s_tx_last),
      .s_tx_lane4    (s_tx_lane4),
      .s_tx_abort    (s_tx_abort),
      .m_mii_tx_data (m_mii_tx_data),
      .m_mii_tx_ctrl (m_mii_tx_ctrl),
      .mtx_link_ready(mtx_link_ready),
      .mtx_next_lane4(mtx_next_lane4),
      .mtx_sof_stb   (mtx_sof_stb),
      .mtx_eof_stb   (mtx_eof_stb),
      .mtx_eof_good  (mtx_eof_good)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------

  bit [31:0] crc_table[256];

  initial begin
    for (int i = 0; i < 256; i++) begin
      automatic bit [31:0] value = i;
      for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hedb88320 : value >> 1;
      crc_table[i] = value;
    end
  end

  function automatic bit [31:0] crc32(input byte bytes[$]);
    bit [31:0] value = 32'hffffffff;
    foreach (bytes[i]) value = crc_table[(value^bytes[i])&8'hff] ^ (value >> 8);
    return ~value;
  endfunction

  typedef struct {
    byte    wire_bytes[$];  // bytes after /S/ up to the terminating control character
    bit     lane4;
    bit     aborted;
    bit     tight;
    integer length;
  } frame_t;

  frame_t expected[$];

  // Preamble, data, padding and FCS as they must follow /S/. An abort_word of -2 is an abort in
  // the cycle after the last word, which sends every lane of the last word and no FCS.
  function automatic frame_t reference(input byte data[$], input bit lane4,
                                       input integer abort_word, input bit tight);
    frame_t        frame;
    byte           body  [$];
    bit     [31:0] fcs;
    frame.lane4 = lane4;
    frame.tight = tight;
    frame.length = data.size();
    frame.aborted = abort_word >= 0 || abort_word == -2;
    body = data;
    if (abort_word == -2) begin
      int words = (data.size() + (lane4 ? 4 : 0) + 7) / 8;
      while (body.size() < 8 * words - (lane4 ? 4 : 0)) body.push_back(8'h00);
      for (int i = 0; i < 6; i++) frame.wire_bytes.push_back(8'h55);
      frame.wire_bytes.push_back(8'hd5);
      foreach (body[i]) frame.wire_bytes.push_back(body[i]);
      return frame;
    end
    while (body.size() < MIN_FRAME) body.push_back(8'h00);
    fcs = crc32(body);
    for (int i = 0; i < 4; i++) body.push_back(fcs[8*i+:8]);
    for (int i = 0; i < 6; i++) frame.wire_bytes.push_back(8'h55);
    frame.wire_bytes.push_back(8'hd5);
    foreach (body[i]) frame.wire_bytes.push_back(body[i]);
    if (frame.aborted) begin
      // the /E/ word replaces data word abort_word, which starts at wire lane 0
      int keep_bytes = 8 * abort_word + 7 - (lane4 ? 4 : 0);
      while (frame.wire_bytes.size() > keep_bytes) void'(frame.wire_bytes.pop_back());
    end
    return frame;
  endfunction

  // ---------------------------------------------------------------------------
  // WIRE MONITOR
  // ---------------------------------------------------------------------------

  typedef enum {
    MON_IDLE,
    MON_FRAME,
    MON_ERROR
  } mon_state_t;

  mon_state_t mon_state = MON_IDLE;
  byte        mon_bytes            [$];
  bit         mon_lane4;
  bit         mon_seen_frame = 0;
  integer     mon_gap = 0;
  integer     mon_error_chars = 0;
  integer     frames_good = 0;
  integer     frames_aborted = 0;
  integer     gaps_min = 1000;
  integer     gaps_max = 0;
  integer     run_frames = 0;
  integer     run_gap_sum = 0;
  integer     tight_frames = 0;
  integer     tight_gap_sum = 0;
  bit         rst_seen = 0;
  bit         covered              [2] [1:320];

  task automatic end_frame(input bit good);
    frame_t frame;
    if (expected.size() == 0) begin
      $error("frame on the wire with nothing expected");
      return;
    end
    frame = expected.pop_front();
    if (good == frame.aborted)
      $error(
          "frame ended %s, expected %s",
          good ? "good" : "with /E/",
          frame.aborted ? "an abort" : "good"
      );
    if (mon_lane4 != frame.lane4) $error("start lane %0d, expected %0d", mon_lane4, frame.lane4);
    if (mon_bytes.size() != frame.wire_bytes.size()) begin
      $error("frame of %0d bytes (%s) has %0d bytes after /S/, expected %0d", frame.length,
             frame.aborted ? "aborted" : "good", mon_bytes.size(), frame.wire_bytes.size());
    end else begin
      foreach (mon_bytes[i]) begin
        if (mon_bytes[i] !== frame.wire_bytes[i]) begin
          $error("frame of %0d bytes, byte %0d is %h, expected %h", frame.length, i, mon_bytes[i],
                 frame.wire_bytes[i]);
          break;
        end
      end
    end
    checks++;
    if (good) begin
      frames_good++;
      covered[frame.lane4][frame.length] = 1;
    end else begin
      // an aborted frame must not end on four bytes that form a good FCS
      byte body[$];
      bit [31:0] fcs;
      for (int i = 7; i < mon_bytes.size() - 4; i++) body.push_back(mon_bytes[i]);
      fcs = crc32(body);
      if (mon_bytes.size() >= 11 && {mon_bytes[$], mon_bytes[$-1], mon_bytes[$-2], mon_bytes[$-3]} == fcs)
        $error("aborted frame carries a good FCS");
      frames_aborted++;
    end
    if (frame.tight) begin
      run_frames++;
      run_gap_sum += mon_gap;
      tight_frames++;
      tight_gap_sum += mon_gap;
      if (run_gap_sum - IPG * run_frames > 3 || IPG * run_frames - run_gap_sum > 3)
        $error(
            "deficit idle count out of range: %0d gap bytes over %0d frames",
            run_gap_sum,
            run_frames
        );
      if (mon_gap < IPG - 3 || mon_gap > IPG + 3) $error("gap of %0d bytes", mon_gap);
    end else begin
      run_frames  = 0;
      run_gap_sum = 0;
    end
  endtask

  always @(posedge clk) begin
    automatic bit saw_start = 0;
    automatic bit saw_end = 0;
    automatic bit end_good = 0;
    if (rst || rst_seen) begin
      if (rst_seen) begin
        if (m_mii_tx_ctrl !== 8'hff || m_mii_tx_data !== {8{IDLE}}) $error("no idles after reset");
        if (mtx_link_ready || mtx_sof_stb || mtx_eof_stb) $error("status active after reset");
        checks++;
      end
      mon_state = MON_IDLE;
      mon_seen_frame = 0;
      run_frames = 0;
      run_gap_sum = 0;
      expected.delete();
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        automatic byte value = m_mii_tx_data[8*lane+:8];
        automatic bit  is_ctrl = m_mii_tx_ctrl[lane];
        case (mon_state)
          MON_IDLE: begin
            if (is_ctrl && value == START) begin
              if (lane != 0 && lane != 4) $error("/S/ in lane %0d", lane);
              if (!mon_seen_frame) mon_gap = IPG;
              if (mon_gap < IPG - 3) $error("gap of %0d bytes", mon_gap);
              gaps_min  = (mon_seen_frame && mon_gap < gaps_min) ? mon_gap : gaps_min;
              gaps_max  = (mon_seen_frame && mon_gap > gaps_max) ? mon_gap : gaps_max;
              mon_state = MON_FRAME;
              mon_lane4 = lane == 4;
              mon_bytes.delete();
              saw_start = 1;
            end else begin
              if (!is_ctrl || value != IDLE) $error("%h (ctrl %0d) between frames", value, is_ctrl);
              mon_gap++;
            end
          end
          MON_FRAME: begin
            if (!is_ctrl) begin
              mon_bytes.push_back(value);
            end else if (value == TERM) begin
              end_frame(1);
              mon_state = MON_IDLE;
              mon_seen_frame = 1;
              mon_gap = 1;
              saw_end = 1;
              end_good = 1;
            end else if (value == ERROR) begin
              if (lane != 0) $error("/E/ word starts in lane %0d", lane);
              mon_state = MON_ERROR;
              mon_error_chars = 1;
            end else begin
              $error("control %h inside a frame", value);
            end
          end
          MON_ERROR: begin
            if (is_ctrl && value == ERROR) begin
              mon_error_chars++;
            end else if (is_ctrl && value == TERM) begin
              if (mon_error_chars != 8 || lane != 0)
                $error("%0d /E/ before /T/ in lane %0d", mon_error_chars, lane);
              end_frame(0);
              mon_state = MON_IDLE;
              mon_seen_frame = 1;
              mon_gap = 1;
              saw_end = 1;
            end else begin
              $error("%h after /E/", value);
            end
          end
        endcase
      end
      if (mtx_sof_stb !== saw_start) $error("sof strobe %b, /S/ seen %b", mtx_sof_stb, saw_start);
      if (mtx_eof_stb !== saw_end) $error("eof strobe %b, /T/ seen %b", mtx_eof_stb, saw_end);
      if (saw_end && mtx_eof_good !== end_good) $error("eof good %b", mtx_eof_good);
      checks++;
    end
    rst_seen = rst;
  end

  // ---------------------------------------------------------------------------
  // PATCH POINT DRIVER
  // ---------------------------------------------------------------------------

  // Words are driven on the falling edge. The first word follows the cycle in which ready and
  // the lane were seen, which is the contract of every upstream unit.
  task automatic idle_inputs();
    s_tx_valid <= 1'b0;
    s_tx_first <= 1'b0;
    s_tx_last  <= 1'b0;
    s_tx_abort <= 1'b0;
    s_tx_keep  <= 8'h00;
    s_tx_data  <= {$urandom, $urandom};
  endtask

  // abort_word -1 sends the whole frame and -2 aborts in the cycle after the last word. delay
  // counts ready cycles left unused.
  task automatic send_frame(input integer length, input integer abort_word, input bit abort_valid,
                            input integer delay, input integer reset_word = -1, input bit lag = 0);
    byte    data                                  [$];
    bit     lane4;
    integer offset;
    integer words;
    bit     tight = delay == 0 && !mtx_link_ready;
    for (int i = 0; i < length; i++) data.push_back($urandom);
    @(negedge clk);
    while (!mtx_link_ready || delay > 0) begin
      if (mtx_link_ready) begin
        delay--;
        tight = 0;
      end
      @(negedge clk);
    end
    lane4 = mtx_next_lane4;
    @(negedge clk);
    // a later first word finds ready and the lane held
    if (lag) begin
      tight = 0;
      @(negedge clk);
    end
    offset = lane4 ? 4 : 0;
    words  = (length + offset + 7) / 8;
    if (abort_word >= words) abort_word = words - 1;
    expected.push_back(reference(data, lane4, abort_word, tight));
    for (int w = 0; w < words; w++) begin
      bit [63:0] word;
      bit [ 7:0] keep;
      if (w == reset_word) begin
        rst <= 1'b1;
        idle_inputs();
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst <= 1'b0;
        return;
      end
      for (int lane = 0; lane < 8; lane++) begin
        int index = 8 * w + lane - offset;
        keep[lane] = index >= 0 && index < length;
        word[8*lane+:8] = keep[lane] ? data[index] : $urandom;
      end
      s_tx_valid <= 1'b1;
      s_tx_data  <= word;
      s_tx_keep  <= keep;
      s_tx_first <= w == 0;
      s_tx_last  <= w == words - 1;
      s_tx_lane4 <= lane4;
      s_tx_abort <= 1'b0;
      if (w == abort_word) begin
        s_tx_abort <= 1'b1;
        s_tx_valid <= abort_valid || w == 0;
        @(negedge clk);
        idle_inputs();
        return;
      end
      @(negedge clk);
    end
    idle_inputs();
    if (abort_word == -2) begin
      s_tx_abort <= 1'b1;
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic drain();
    while (expected.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------

  integer lane_misses;

  initial begin
    byte probe[$];
    for (int i = 1; i <= 9; i++) probe.push_back(8'h30 + i);
    if (crc32(probe) !== 32'hcbf43926) $fatal(1, "reference CRC is wrong");

    repeat (3) @(negedge clk);
    rst <= 1'b0;

    // every length in both start lanes, back to back
    for (int length = 1; length <= 300; length++) begin
      for (
          int attempt = 0; attempt < 12 && !(covered[0][length] && covered[1][length]); attempt++
      ) begin
        send_frame(length, -1, 0, 0);
        if (attempt > 2) send_frame($urandom_range(1, 120), -1, 0, 0);
        if (expected.size() > 4) @(posedge clk);
      end
    end
    drain();
    lane_misses = 0;
    for (int length = 1; length <= 300; length++) begin
      if (!covered[0][length] || !covered[1][length]) lane_misses++;
    end
    if (lane_misses != 0) $error("%0d lengths not sent in both start lanes", lane_misses);

    // random gaps before the start
    repeat (300) send_frame($urandom_range(1, 200), -1, 0, $urandom_range(0, 3));
    drain();

    // first words a cycle after ready was seen
    repeat (300)
    send_frame($urandom_range(1, 200), ($urandom_range(0, 5) == 0) ? 1 : -1, 1, 0, -1, 1);
    drain();

    // abort in every word position, with and without valid
    for (int length = 1; length <= 90; length += 1) begin
      for (int word = 0; word <= (length + 11) / 8; word++) begin
        send_frame(length, word, $urandom_range(0, 1), $urandom_range(0, 1));
      end
    end
    drain();

    // abort in the cycle after the last word, every length around the padding limit
    for (int length = 1; length <= 90; length += 1) begin
      send_frame(length, -2, 0, 0);
      send_frame($urandom_range(1, 120), -1, 0, 0);
    end
    drain();

    // a long back-to-back run for the average gap
    repeat (2000)
    send_frame($urandom_range(40, 140), ($urandom_range(0, 9) == 0) ? $urandom_range(0, 20
               ) : (($urandom_range(0, 19) == 0) ? -2 : -1), 1, 0);
    drain();

    // reset in mid-frame, then a frame on the first ready cycle
    repeat (60) begin
      send_frame($urandom_range(20, 200), -1, 0, 0, $urandom_range(0, 10));
      send_frame($urandom_range(1, 100), -1, 0, 0);
    end
    drain();

    if (tight_frames < 1000) $error("only %0d back-to-back frames", tight_frames);
    $display("average gap %0.3f bytes over %0d back-to-back frames, range %0d to %0d",
             real'(tight_gap_sum) / tight_frames, tight_frames, gaps_min, gaps_max);
    $display("PASS tb_mst_mac_tx checks=%0d good=%0d aborted=%0d", checks, frames_good,
             frames_aborted);
    $finish;
  end

endmodule
