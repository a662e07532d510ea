// Loopback of the transmit MAC into the receive MAC, with aborts and resets.
`timescale 1ns / 1ps

module tb_mst_mac_loop;

  localparam integer WATCHDOG_CYCLES = 300000;
  localparam integer MIN_FRAME = 60;

  typedef struct {
    byte data[$];
    bit  bad;
    int  known;  // leading bytes that were sent as data, the rest were /E/
  } frame_t;

  reg            clk = 1'b0;
  reg            rst = 1'b1;
  reg            s_tx_valid = 1'b0;
  reg     [63:0] s_tx_data = '0;
  reg     [ 7:0] s_tx_keep = '0;
  reg            s_tx_first = 1'b0;
  reg            s_tx_last = 1'b0;
  reg            s_tx_lane4 = 1'b0;
  reg            s_tx_abort = 1'b0;
  wire    [63:0] mii_data;
  wire    [ 7:0] mii_ctrl;
  wire           mtx_link_ready;
  wire           mtx_next_lane4;
  wire           mrx_valid;
  wire    [63:0] mrx_data;
  wire    [ 7:0] mrx_keep;
  wire           mrx_first;
  wire           mrx_last;
  wire           mrx_bad;

  integer        cycle = 0;
  integer        checks = 0;
  integer        frames_good = 0;
  integer        frames_bad = 0;
  frame_t        expected          [$];

  always #1.28 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  mst_mac_tx u_tx (
      .clk           (clk),
      .rst           (rst),
      .s_tx_valid    (s_tx_valid),
      .s_tx_data     (s_tx_data),
      .s_tx_keep     (s_tx_keep),
      .s_tx_first    (s_tx_first),
      .s_tx_last     (s_tx_last),
      .s_tx_lane4    (s_tx_lane4),
      .s_tx_abort    (s_tx_abort),
      .m_mii_tx_data (mii_data),
      .m_mii_tx_ctrl (mii_ctrl),
      .mtx_link_ready(mtx_link_ready),
      .mtx_next_lane4(mtx_next_lane4),
      .mtx_sof_stb   (),
      .mtx_eof_stb   (),
      .mtx_eof_good  ()
  );

  mst_mac_rx u_rx (
      .clk          (clk),
      .rst          (rst),
      .s_mii_rx_data(mii_data),
      .s_mii_rx_ctrl(mii_ctrl),
      .mrx_valid    (mrx_valid),
      .mrx_data     (mrx_data),
      .mrx_keep     (mrx_keep),
      .mrx_first    (mrx_first),
      .mrx_last     (mrx_last),
      .mrx_bad      (mrx_bad)
  );

  // TRANSMIT SIDE
  task automatic idle_inputs();
    s_tx_valid <= 1'b0;
    s_tx_first <= 1'b0;
    s_tx_last  <= 1'b0;
    s_tx_abort <= 1'b0;
    s_tx_keep  <= 8'h00;
  endtask

  task automatic send_frame(input integer length, input integer abort_word);
    byte    data[$];
    frame_t frame;
    integer offset;
    integer words;
    integer sent_bytes;
    for (int i = 0; i < length; i++) data.push_back($urandom);
    @(negedge clk);
    while (!mtx_link_ready) @(negedge clk);
    offset = mtx_next_lane4 ? 4 : 0;
    // ready leads the slot by one cycle, so the first word goes in the next cycle
    @(negedge clk);
    words  = (length + offset + 7) / 8;
    for (int w = 0; w < words; w++) begin
      bit [63:0] word;
      bit [ 7:0] keep;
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
      s_tx_lane4 <= offset == 4;
      s_tx_abort <= w == abort_word;
      @(negedge clk);
      if (w == abort_word) break;
    end
    idle_inputs();

    // The receiver cuts four bytes before the end. An aborted frame ends at the /T/ after its
    // word of /E/, and the /E/ bytes count as frame bytes.
    if (abort_word >= 0 && abort_word < words) begin
      sent_bytes  = 8 * abort_word - offset + 8;
      frame.known = 8 * abort_word - offset;
      frame.bad   = 1;
    end else begin
      while (data.size() < MIN_FRAME) data.push_back(8'h00);
      sent_bytes  = data.size() + 4;
      frame.known = data.size();
      frame.bad   = 0;
    end
    for (int i = 0; i < sent_bytes - 4; i++) frame.data.push_back(i < frame.known ? data[i] : 8'h00);
    if (sent_bytes > 4) expected.push_back(frame);
  endtask

  // RECEIVE SIDE
  byte got[$];

  always @(posedge clk) begin
    if (!rst && mrx_valid) begin
      if (mrx_first) got.delete();
      for (int lane = 0; lane < 8; lane++) if (mrx_keep[lane]) got.push_back(mrx_data[8*lane+:8]);
      if (mrx_last) begin
        if (expected.size() == 0) begin
          $error("frame received with nothing expected");
        end else begin
          automatic frame_t frame = expected.pop_front();
          automatic bit same = got.size() == frame.data.size();
          foreach (got[i]) if (same && i < frame.known && got[i] !== frame.data[i]) same = 0;
          if (mrx_bad !== frame.bad || !same)
            $error(
                "frame of %0d bytes (bad %b) received as %0d bytes (bad %b)",
                frame.data.size(),
                frame.bad,
                got.size(),
                mrx_bad
            );
          if (frame.bad) frames_bad++;
          else frames_good++;
          checks++;
        end
      end
    end
  end

  task automatic drain();
    repeat (40) @(posedge clk);
    if (expected.size() != 0) $error("%0d frames not received", expected.size());
    expected.delete();
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst <= 1'b0;
    for (int length = 1; length <= 200; length++) send_frame(length, -1);
    drain();
    repeat (1500) begin
      send_frame($urandom_range(1, 300), ($urandom_range(0, 4) == 0) ? $urandom_range(0, 40) : -1);
    end
    drain();
    repeat (20) begin
      send_frame($urandom_range(100, 300), -1);
      repeat ($urandom_range(1, 30)) @(negedge clk);
      rst <= 1'b1;
      repeat (2) @(negedge clk);
      rst <= 1'b0;
      expected.delete();
      send_frame($urandom_range(60, 120), -1);
      drain();
    end
    $display("PASS tb_mst_mac_loop checks=%0d good=%0d bad=%0d", checks, frames_good, frames_bad);
    $finish;
  end

endmodule
