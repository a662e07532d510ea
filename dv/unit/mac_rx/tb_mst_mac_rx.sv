// Unit test of the receive MAC with generated 25GMII frames in both start lanes.
`timescale 1ns / 1ps

module tb_mst_mac_rx;

  localparam integer WATCHDOG_CYCLES = 400000;
  localparam byte IDLE = 8'h07;
  localparam byte START = 8'hfb;
  localparam byte TERM = 8'hfd;
  localparam byte ERROR = 8'hfe;
  localparam byte SEQUENCE = 8'h9c;

  typedef enum {
    KIND_GOOD,
    KIND_BAD_FCS,
    KIND_RUNT,
    KIND_OVERSIZE,
    KIND_ERROR_CHAR,
    KIND_NO_TERM,
    KIND_CUT_BY_START,
    KIND_BAD_SFD,
    KIND_CUT_BY_IDLE,
    KIND_CUT_BY_CTRL,
    KIND_ERROR_NO_TERM
  } kind_t;

  typedef struct {
    byte data[$];
    bit  bad;
    int  error_at;  // byte sent as /E/, whose value is not checked
    kind_t kind;
    bit    lane4;
  } frame_t;

  reg            clk = 1'b0;
  reg            rst = 1'b1;
  reg     [63:0] s_mii_rx_data = {8{IDLE}};
  reg     [ 7:0] s_mii_rx_ctrl = 8'hff;
  wire           mrx_valid;
  wire    [63:0] mrx_data;
  wire    [ 7:0] mrx_keep;
  wire           mrx_first;
  wire           mrx_last;
  wire           mrx_bad;

  integer        cycle = 0;
  integer        checks = 0;

  always #1.28 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  mst_mac_rx u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_mii_rx_data(s_mii_rx_data),
      .s_mii_rx_ctrl(s_mii_rx_ctrl),
      .mrx_valid    (mrx_valid),
      .mrx_data     (mrx_data),
      .mrx_keep     (mrx_keep),
      .mrx_first    (mrx_first),
      .mrx_last     (mrx_last),
      .mrx_bad      (mrx_bad)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE CRC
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

  // ---------------------------------------------------------------------------
  // WIRE DRIVER
  // ---------------------------------------------------------------------------

  byte    stream_byte      [     $];
  bit     stream_ctrl      [     $];
  longint pushed = 0;
  integer gap = 100;
  frame_t expected         [     $];
  integer sent             [kind_t];
  integer lane4_starts = 0;

  task automatic push_char(input byte value, input bit is_ctrl);
    stream_byte.push_back(value);
    stream_ctrl.push_back(is_ctrl);
    pushed++;
    if (!is_ctrl || value != IDLE) gap = 0;
    else gap++;
  endtask

  always @(posedge clk) begin
    bit [63:0] word;
    bit [ 7:0] ctrl;
    for (int lane = 0; lane < 8; lane++) begin
      if (stream_byte.size() != 0) begin
        word[8*lane+:8] = stream_byte.pop_front();
        ctrl[lane] = stream_ctrl.pop_front();
      end else begin
        word[8*lane+:8] = IDLE;
        ctrl[lane] = 1'b1;
        pushed++;
        gap++;
      end
    end
    s_mii_rx_data <= word;
    s_mii_rx_ctrl <= ctrl;
  end

  // min_gap counts /T/ and idles between the FCS and the next /S/. An error character or a
  // cut lands on byte at of the frame and FCS, or on a random byte when at is negative.
  task automatic send_frame(input kind_t kind, input integer length, input integer min_gap,
                            input bit lane4, input integer at = -1);
    byte           body     [$];
    frame_t        frame;
    bit     [31:0] fcs;
    integer        cut = -1;
    while (stream_byte.size() > 64) @(posedge clk);
    for (int i = 0; i < length; i++) body.push_back($urandom);
    fcs = crc32(body);
    for (int i = 0; i < 4; i++) body.push_back(fcs[8*i+:8]);
    if (kind == KIND_BAD_FCS)
      body[$urandom_range(0, body.size()-1)] ^= 8'h01 << $urandom_range(0, 7);
    if (kind inside {KIND_ERROR_CHAR, KIND_CUT_BY_START, KIND_CUT_BY_IDLE, KIND_CUT_BY_CTRL,
                     KIND_ERROR_NO_TERM})
      cut = (at >= 0) ? at : $urandom_range(0, body.size() - 1);

    // idles up to the gap and the chosen start lane
    while (gap < min_gap || (pushed % 8) != (lane4 ? 4 : 0)) push_char(IDLE, 1);
    lane4_starts += lane4;
    push_char(START, 1);
    for (int i = 0; i < 6; i++) push_char(8'h55, 0);
    push_char((kind == KIND_BAD_SFD) ? 8'hd4 : 8'hd5, 0);
    for (int i = 0; i < body.size(); i++) begin
      if (i == cut) break;
      push_char(body[i], 0);
    end

    // The last four bytes before the end are taken as the FCS and removed. An error character
    // is a frame byte, so only a control character that is not /E/ ends the frame early.
    frame.bad = kind != KIND_GOOD;
    frame.error_at = -1;
    frame.kind = kind;
    frame.lane4 = lane4;
    if (kind == KIND_ERROR_CHAR || kind == KIND_ERROR_NO_TERM) begin
      frame.error_at = cut;
      cut = -1;
    end
    for (int i = 0; i < ((cut >= 0) ? cut : body.size()) - 4; i++) frame.data.push_back(body[i]);
    if (frame.data.size() != 0) expected.push_back(frame);
    sent[kind]++;

    case (kind)
      KIND_ERROR_CHAR, KIND_ERROR_NO_TERM: begin
        push_char(ERROR, 1);
        for (int i = frame.error_at + 1; i < body.size(); i++) push_char(body[i], 0);
        push_char((kind == KIND_ERROR_CHAR) ? TERM : IDLE, 1);
      end
      KIND_NO_TERM, KIND_CUT_BY_IDLE: push_char(IDLE, 1);
      KIND_CUT_BY_CTRL: push_char(SEQUENCE, 1);
      KIND_CUT_BY_START: gap = 100;
      default: push_char(TERM, 1);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // OUTPUT MONITOR
  // ---------------------------------------------------------------------------

  byte    got             [$];
  bit     in_frame = 0;
  integer frames_good = 0;
  integer frames_bad = 0;
  bit     rst_seen = 0;

  always @(posedge clk) begin
    if (rst || rst_seen) begin
      if (rst_seen && mrx_valid) $error("valid after reset");
      in_frame = 0;
    end else if (mrx_valid) begin
      if (mrx_first == in_frame) $error("first %b inside a frame %b", mrx_first, in_frame);
      if (mrx_first) got.delete();
      in_frame = !mrx_last;
      for (int lane = 0; lane < 8; lane++) if (mrx_keep[lane]) got.push_back(mrx_data[8*lane+:8]);
      if (!mrx_last && mrx_keep != 8'hff) $error("partial word %h before the last", mrx_keep);
      if (mrx_bad && !mrx_last) $error("bad without last");
      if (mrx_last) begin
        frame_t frame;
        if (expected.size() == 0) begin
          $error("frame received with nothing expected");
        end else begin
          frame = expected.pop_front();
          if (mrx_bad !== frame.bad)
            $error(
                "%s frame of %0d bytes: bad %b, expected %b", frame.kind.name(), frame.data.size(),
                mrx_bad, frame.bad
            );
          if (got.size() != frame.data.size()) begin
            $error("%s frame of %0d bytes (error at %0d, lane4 %0b) received as %0d",
                   frame.kind.name(), frame.data.size(), frame.error_at, frame.lane4, got.size());
          end else begin
            foreach (got[i]) begin
              if (i != frame.error_at && got[i] !== frame.data[i]) begin
                $error("byte %0d is %h, expected %h", i, got[i], frame.data[i]);
                break;
              end
            end
          end
          if (frame.bad) frames_bad++;
          else frames_good++;
          checks++;
        end
      end
    end
    rst_seen = rst;
  end

  task automatic drain();
    repeat (20) @(posedge clk);
    while (stream_byte.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (expected.size() != 0) $error("%0d frames not received", expected.size());
    expected.delete();
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------

  int limit_lengths[6] = '{59, 60, 1517, 1518, 1519, 1600};
  int error_bytes[2] = '{58, 30};

  initial begin
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    // every length from runt to a few hundred bytes, both lanes
    for (int length = 1; length <= 300; length++) begin
      send_frame(length < 60 ? KIND_RUNT : KIND_GOOD, length, 12, 0);
      send_frame(length < 60 ? KIND_RUNT : KIND_GOOD, length, 12, 1);
    end
    drain();

    // back-to-back minimum frames at the shortest gaps a DIC transmitter makes
    repeat (400) send_frame(KIND_GOOD, 60, $urandom_range(9, 12), $urandom_range(0, 1));
    drain();

    // size limits
    foreach (limit_lengths[i]) begin
      automatic int length = limit_lengths[i];
      for (int lane = 0; lane < 2; lane++) begin
        send_frame(length < 60 ? KIND_RUNT : length > 1518 ? KIND_OVERSIZE : KIND_GOOD, length, 12,
                   lane);
      end
    end
    drain();

    // errors mixed with good frames
    repeat (1500) begin
      automatic kind_t kind = kind_t'($urandom_range(0, 7));
      automatic int length = $urandom_range(60, 200);
      if (kind == KIND_RUNT) length = $urandom_range(1, 59);
      if (kind == KIND_OVERSIZE) length = $urandom_range(1519, 1530);
      send_frame(kind, length, $urandom_range(9, 20), $urandom_range(0, 1));
    end
    drain();

    // reset in mid-frame, then traffic again
    repeat (20) begin
      send_frame(KIND_GOOD, $urandom_range(300, 600), 12, $urandom_range(0, 1));
      repeat ($urandom_range(0, 60)) @(posedge clk);
      rst <= 1'b1;
      pushed -= stream_byte.size();
      stream_byte.delete();
      stream_ctrl.delete();
      repeat ($urandom_range(1, 3)) @(posedge clk);
      expected.delete();
      rst <= 1'b0;
      send_frame(KIND_GOOD, $urandom_range(60, 100), 12, $urandom_range(0, 1));
      drain();
    end

    // An error character in a minimum frame keeps the frame whole and bad, wherever it falls
    foreach (error_bytes[i]) begin
      for (int lane = 0; lane < 2; lane++) send_frame(KIND_ERROR_CHAR, 60, 12, lane, error_bytes[i]);
    end
    drain();
    for (int at = 0; at < 64; at++) begin
      for (int lane = 0; lane < 2; lane++) send_frame(KIND_ERROR_CHAR, 60, 12, lane, at);
    end
    drain();

    // A terminate that never comes: the frame ends at the next control character that is not /E/
    for (int at = 0; at < 64; at++) begin
      for (int lane = 0; lane < 2; lane++) begin
        send_frame(KIND_ERROR_NO_TERM, 60, 12, lane, at);
        send_frame(KIND_CUT_BY_IDLE, 60, 12, lane, at);
        send_frame(KIND_CUT_BY_CTRL, 60, 12, lane, at);
        send_frame(KIND_CUT_BY_START, 60, 12, lane, at);
      end
    end
    drain();

    if (sent[KIND_ERROR_CHAR] < 100 || sent[KIND_NO_TERM] < 100 || sent[KIND_CUT_BY_START] < 100
        || sent[KIND_BAD_SFD] < 100)
      $error("too few error frames");
    $display("PASS tb_mst_mac_rx checks=%0d good=%0d bad=%0d lane4_starts=%0d", checks,
             frames_good, frames_bad, lane4_starts);
    $finish;
  end

endmodule
