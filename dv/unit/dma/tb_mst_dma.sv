// Unit testbench of the DMA rings behind the AXI isolation stage.
module tb_mst_dma;

  localparam real CLK_PERIOD = 2.56;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_bus = 1'b1;
  always #(CLK_PERIOD / 2) clk = ~clk;

  int checks = 0;
  int orphan_cycles = 0;
  always @(posedge clk) if (!quiet) orphan_cycles++;
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) $error("check failed: %s", what);
  endtask

  // REGISTER BUS
  logic reg_req = 0, reg_we = 0;
  logic [19:0] reg_addr = 0;
  logic [31:0] reg_wdata = 0;
  logic [3:0] reg_wstrb = 0;
  logic dma_reg_ack, dma_reg_err;
  logic [31:0] dma_reg_rdata;

  // DMA TO ISOLATION STAGE
  logic [3:0] d_awid, d_arid;
  logic [63:0] d_awaddr, d_araddr;
  logic [7:0] d_awlen, d_arlen;
  logic d_awvalid, d_awready, d_wlast, d_wvalid, d_wready, d_bvalid, d_bready;
  logic d_arvalid, d_arready, d_rlast, d_rvalid, d_rready;
  logic [127:0] d_wdata, d_rdata;
  logic [15:0] d_wstrb;
  logic [1:0] d_bresp, d_rresp;
  logic quiet;

  // LINK
  logic [3:0] awid, arid;
  logic [63:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [127:0] wdata, rdata;
  logic [15:0] wstrb;
  logic [1:0] bresp, rresp;

  // RETRANSMIT BUFFER SIDE
  logic seg_valid, seg_ready = 1'b1;
  logic [5:0] seg_session;
  logic [10:0] seg_len;
  logic [7:0] seg_flags;
  logic dat_valid, dat_ready = 1'b1, dat_last, dat_error;
  logic [127:0] dat_data;
  logic [5:0] mss_session;
  logic [15:0] mss_value = 16'd1460;

  // RX FIFO SIDE
  logic rx_valid = 0, rx_ready, rx_last = 0;
  logic [127:0] rx_data = 0;
  logic [15:0] rx_keep = 0;
  logic [5:0] rx_session = 0;
  logic [10:0] rx_len = 0;
  logic [31:0] rx_seq = 0;
  logic rx_release;

  // EVENTS
  logic eng_evt_valid = 0;
  logic [5:0] eng_evt_session = 0;
  logic [3:0] eng_evt_state = 0;
  logic ins_rec_valid = 0;
  logic irq_rx, irq_evt, irq_error;

  // HOST COUNTS
  logic desc_finish;
  logic [5:0] desc_session;
  logic eng_reset_stb = 0;
  logic [5:0] eng_reset_session = 0;
  logic cmd_req = 0;
  logic [31:0] cmd_wdata = 0;
  logic cmd_ack = 0;
  logic [5:0] status_session = 0;
  logic [31:0] count_segments, count_bytes, count_descriptors;

  mst_dma #(
      .SESSIONS(64)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .rst_bus         (rst_bus),
      .reg_req         (reg_req),
      .reg_we          (reg_we),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_wstrb       (reg_wstrb),
      .reg_sel_dma     (1'b1),
      .dma_reg_ack     (dma_reg_ack),
      .dma_reg_rdata   (dma_reg_rdata),
      .dma_reg_err     (dma_reg_err),
      .m_axi_awid      (d_awid),
      .m_axi_awaddr    (d_awaddr),
      .m_axi_awlen     (d_awlen),
      .m_axi_awvalid   (d_awvalid),
      .m_axi_awready   (d_awready),
      .m_axi_wdata     (d_wdata),
      .m_axi_wstrb     (d_wstrb),
      .m_axi_wlast     (d_wlast),
      .m_axi_wvalid    (d_wvalid),
      .m_axi_wready    (d_wready),
      .m_axi_bresp     (d_bresp),
      .m_axi_bvalid    (d_bvalid),
      .m_axi_bready    (d_bready),
      .m_axi_arid      (d_arid),
      .m_axi_araddr    (d_araddr),
      .m_axi_arlen     (d_arlen),
      .m_axi_arvalid   (d_arvalid),
      .m_axi_arready   (d_arready),
      .m_axi_rdata     (d_rdata),
      .m_axi_rresp     (d_rresp),
      .m_axi_rlast     (d_rlast),
      .m_axi_rvalid    (d_rvalid),
      .m_axi_rready    (d_rready),
      .bus_quiet       (quiet),
      .dma_seg_valid   (seg_valid),
      .dma_seg_ready   (seg_ready),
      .dma_seg_session (seg_session),
      .dma_seg_len     (seg_len),
      .dma_seg_flags   (seg_flags),
      .dma_dat_valid   (dat_valid),
      .dma_dat_ready   (dat_ready),
      .dma_dat_data    (dat_data),
      .dma_dat_last    (dat_last),
      .dma_dat_error   (dat_error),
      .dma_mss_session (mss_session),
      .dma_mss_value   (mss_value),
      .rxf_c2h_valid   (rx_valid),
      .rxf_c2h_ready   (rx_ready),
      .rxf_c2h_data    (rx_data),
      .rxf_c2h_keep    (rx_keep),
      .rxf_c2h_last    (rx_last),
      .rxf_c2h_session (rx_session),
      .rxf_c2h_len     (rx_len),
      .rxf_c2h_seq     (rx_seq),
      .dma_rxf_release (rx_release),
      .dma_desc_finish (desc_finish),
      .dma_desc_session(desc_session),
      .eng_evt_valid   (eng_evt_valid),
      .eng_evt_session (eng_evt_session),
      .eng_evt_state   (eng_evt_state),
      .ins_rec_valid   (ins_rec_valid),
      .ins_rec_order_id(16'h1234),
      .ins_rec_session (6'd9),
      .ins_rec_template(3'd5),
      .ins_rec_status  (4'd0),
      .ins_rec_arm_ts  (64'd100),
      .ins_rec_first_ts(64'd103),
      .ins_rec_last_ts (64'd111),
      .irq_rx          (irq_rx),
      .irq_evt         (irq_evt),
      .irq_error       (irq_error)
  );

  mst_host_count #(
      .SESSIONS(64)
  ) u_count (
      .clk               (clk),
      .rst               (rst),
      .dma_seg_valid     (seg_valid),
      .dma_seg_ready     (seg_ready),
      .dma_seg_session   (seg_session),
      .dma_seg_len       (seg_len),
      .dma_dat_valid     (dat_valid),
      .dma_dat_ready     (dat_ready),
      .dma_dat_last      (dat_last),
      .dma_dat_error     (dat_error),
      .dma_desc_finish   (desc_finish),
      .dma_desc_session  (desc_session),
      .eng_reset_stb     (eng_reset_stb),
      .eng_reset_session (eng_reset_session),
      .reg_req           (cmd_req),
      .reg_we            (1'b1),
      .reg_addr          (20'h20000),
      .reg_wdata         (cmd_wdata),
      .reg_sel_command   (cmd_req),
      .command_reg_ack   (cmd_ack),
      .command_reg_err   (1'b0),
      .stb_status_session(status_session),
      .hsc_st_segments   (count_segments),
      .hsc_st_bytes      (count_bytes),
      .hsc_st_descriptors(count_descriptors)
  );

  mst_axi_iso u_iso (
      .clk          (clk),
      .rst          (rst),
      .rst_bus      (rst_bus),
      .s_axi_awid   (d_awid),
      .s_axi_awaddr (d_awaddr),
      .s_axi_awlen  (d_awlen),
      .s_axi_awvalid(d_awvalid),
      .s_axi_awready(d_awready),
      .s_axi_wdata  (d_wdata),
      .s_axi_wstrb  (d_wstrb),
      .s_axi_wlast  (d_wlast),
      .s_axi_wvalid (d_wvalid),
      .s_axi_wready (d_wready),
      .s_axi_bresp  (d_bresp),
      .s_axi_bvalid (d_bvalid),
      .s_axi_bready (d_bready),
      .s_axi_arid   (d_arid),
      .s_axi_araddr (d_araddr),
      .s_axi_arlen  (d_arlen),
      .s_axi_arvalid(d_arvalid),
      .s_axi_arready(d_arready),
      .s_axi_rdata  (d_rdata),
      .s_axi_rresp  (d_rresp),
      .s_axi_rlast  (d_rlast),
      .s_axi_rvalid (d_rvalid),
      .s_axi_rready (d_rready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .quiet        (quiet)
  );

  // HOST MEMORY
  // Byte memory with random ready delays. It is not reset with the DMA, so bursts cut by a
  // reset keep arriving, as they would from a real interconnect.
  byte unsigned memory[longint];
  longint error_address = -1;  // a read beat from this address is answered with SLVERR
  int unsigned stall_percent = 30;

  function automatic byte unsigned mem_read(longint address);
    return memory.exists(address) ? memory[address] : 8'(address * 7 + 3);
  endfunction

  typedef struct {
    longint address;
    int beats;
  } burst_t;
  burst_t read_queue[$];
  burst_t write_queue[$];
  int write_beats_seen = 0;
  int writes_open = 0;

  always @(posedge clk) begin
    if (rst_bus) begin
      arready <= 0;
      awready <= 0;
      wready <= 0;
      rvalid <= 0;
      bvalid <= 0;
      read_queue.delete();
      write_queue.delete();
      writes_open = 0;
    end else begin
      arready <= ($urandom_range(99) >= stall_percent);
      awready <= ($urandom_range(99) >= stall_percent);
      // The memory takes write data only behind an accepted address, which AXI allows.
      wready  <= ($urandom_range(99) >= stall_percent) && (write_queue.size() > (wvalid && wready && wlast ? 1 : 0) || (awvalid && awready));

      if (arvalid && arready) read_queue.push_back('{araddr, int'(arlen) + 1});
      if (awvalid && awready) begin
        write_queue.push_back('{awaddr, int'(awlen) + 1});
        writes_open++;
      end

      if (wvalid && wready) begin
        if (write_queue.size() == 0) $error("W beat without an address");
        else begin
          for (int lane = 0; lane < 16; lane++)
          if (wstrb[lane]) memory[write_queue[0].address+lane] = wdata[8*lane+:8];
          write_queue[0].address += 16;
          write_queue[0].beats--;
          if ((write_queue[0].beats == 0) != wlast) $error("WLAST out of place");
          if (write_queue[0].beats == 0) begin
            void'(write_queue.pop_front());
            bvalid <= 1'b1;
            bresp  <= 2'b00;
          end
        end
      end else if (bvalid && bready) begin
        bvalid <= 1'b0;
        writes_open--;
      end

      if (rvalid && rready) begin
        read_queue[0].beats--;
        read_queue[0].address += 16;
        if (read_queue[0].beats == 0) void'(read_queue.pop_front());
        rvalid <= 1'b0;
      end else if (!rvalid && read_queue.size() > 0 && $urandom_range(99) >= stall_percent) begin
        rvalid <= 1'b1;
        rresp  <= (read_queue[0].address == error_address) ? 2'b10 : 2'b00;
        rlast  <= (read_queue[0].beats == 1);
        for (int lane = 0; lane < 16; lane++) rdata[8*lane+:8] <= mem_read(read_queue[0].address + lane);
      end
    end
  end

  // REGISTER TASKS
  task automatic reg_write(input logic [11:0] offset, input logic [31:0] value, input bit expect_err = 0,
                          input logic [3:0] strobes = 4'hf);
    @(posedge clk);
    reg_req   <= 1;
    reg_we    <= 1;
    reg_addr  <= 20'h80000 | offset;
    reg_wdata <= value;
    reg_wstrb <= strobes;
    @(posedge clk);
    reg_req <= 0;
    do @(posedge clk); while (!dma_reg_ack);
    check(dma_reg_err == expect_err, $sformatf("write %h error %0d", offset, dma_reg_err));
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] value);
    @(posedge clk);
    reg_req  <= 1;
    reg_we   <= 0;
    reg_addr <= 20'h80000 | offset;
    @(posedge clk);
    reg_req <= 0;
    do @(posedge clk); while (!dma_reg_ack);
    value = dma_reg_rdata;
  endtask

  // RING SET-UP
  localparam longint H2C_BASE = 64'h1_0000_0000;
  localparam longint RX_BASE = 64'h2_0000_0000;
  localparam longint EVT_BASE = 64'h3_0000_0000;

  task automatic setup_rings();
    reg_write(12'h010, H2C_BASE[31:0]);
    reg_write(12'h014, H2C_BASE[63:32]);
    reg_write(12'h018, 32'd3);
    reg_write(12'h030, RX_BASE[31:0]);
    reg_write(12'h034, RX_BASE[63:32]);
    reg_write(12'h038, 32'd2);
    reg_write(12'h050, EVT_BASE[31:0]);
    reg_write(12'h054, EVT_BASE[63:32]);
    reg_write(12'h058, 32'd2);
    reg_write(12'h000, 32'd7);
  endtask

  task automatic put_descriptor(input int index, input longint address, input int length,
                                input int session);
    longint at = H2C_BASE + 16 * (index % 8);
    for (int i = 0; i < 8; i++) memory[at+i] = address[8*i+:8];
    memory[at+8]  = length[7:0];
    memory[at+9]  = length[15:8];
    memory[at+10] = session[7:0];
    memory[at+11] = 8'h08;
    for (int i = 12; i < 16; i++) memory[at+i] = 0;
  endtask

  // SEGMENT SINK
  byte unsigned got_bytes[$];
  int got_segments = 0;
  int got_error_beats = 0;
  int got_session;
  int got_len;
  always @(posedge clk) begin
    if (seg_valid && seg_ready) begin
      got_session = seg_session;
      got_len = seg_len;
    end
    if (dat_valid && dat_ready) begin
      for (int lane = 0; lane < 16; lane++) got_bytes.push_back(dat_data[8*lane+:8]);
      if (dat_error) got_error_beats++;
      if (dat_last) got_segments++;
    end
  end

  task automatic expect_segment(input longint address, input int length, input int session);
    int segments_before = got_segments;
    got_bytes.delete();
    while (got_segments == segments_before) @(posedge clk);
    check(got_session == session, "segment session");
    check(got_len == length, $sformatf("segment length %0d, expected %0d", got_len, length));
    for (int i = 0; i < length; i++)
    check(got_bytes[i] == mem_read(address + i), $sformatf("payload byte %0d", i));
  endtask

  task automatic wait_cons(input int value);
    logic [31:0] cons;
    do reg_read(12'h020, cons); while (cons != value);
  endtask

  // RECEIVED PAYLOAD SOURCE
  task automatic send_rx(input int session, input int length, input int seq);
    int beats = (length + 15) / 16;
    @(posedge clk);
    rx_session <= session;
    rx_len <= length;
    rx_seq <= seq;
    for (int beat = 0; beat < beats; beat++) begin
      rx_valid <= 1;
      for (int lane = 0; lane < 16; lane++) rx_data[8*lane+:8] <= 8'(seq + 16 * beat + lane);
      rx_keep <= (beat == beats - 1 && length % 16 != 0) ? 16'((1 << (length % 16)) - 1) : 16'hffff;
      rx_last <= (beat == beats - 1);
      do @(posedge clk); while (!rx_ready);
    end
    rx_valid <= 0;
    rx_last  <= 0;
  endtask

  task automatic check_rx_entry(input int index, input int session, input int length, input int seq);
    longint entry = RX_BASE + 2048 * (index % 4);
    check(mem_read(entry) == length[7:0] && mem_read(entry + 1) == length[15:8], "rx entry length");
    check(mem_read(entry + 2) == session, "rx entry session");
    check({mem_read(entry + 7), mem_read(entry + 6), mem_read(entry + 5), mem_read(entry + 4)} == seq,
          "rx entry sequence");
    for (int i = 0; i < length; i++)
    check(mem_read(entry + 16 + i) == 8'(seq + i), $sformatf("rx entry byte %0d", i));
  endtask

  // RING BASE ALIGNMENT
  // A base write whose value new_value its strobes has a bit below the entry size set gets SLVERR
  // and leaves the register as it was: bits 3:0 of the transmit base (16-byte descriptors),
  // 10:0 of the receive base (2 KiB entries) and 4:0 of the event base (32-byte records).
  logic [31:0] base_model[logic [11:0]];  // bits 31:0 of each base, 0 after reset
  int base_refusals = 0;

  task automatic base_write(input logic [11:0] offset, input logic [31:0] value,
                            input logic [3:0] strobes, input int entry_log2);
    logic [31:0] old_value = base_model.exists(offset) ? base_model[offset] : 32'd0;
    logic [31:0] new_value;
    logic [31:0] mask = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
    logic [31:0] merged;
    bit refused;
    merged = (old_value & ~mask) | (value & mask);
    refused = (merged & ((32'd1 << entry_log2) - 1)) != 0;
    reg_write(offset, value, refused, strobes);
    reg_read(offset, new_value);
    check(new_value == (refused ? old_value : merged), $sformatf(
          "base %h after %h with strobes %b: %h, expected %h", offset, value, strobes, new_value,
          refused ? old_value : merged));
    if (refused) base_refusals++;
    else base_model[offset] = merged;
  endtask

  task automatic base_alignment(input logic [11:0] offset, input int entry_log2);
    base_write(offset, 32'h1234_5000 & ~((32'd1 << entry_log2) - 1), 4'hf, entry_log2);
    for (int bit_index = 0; bit_index < 16; bit_index++)
    base_write(offset, 32'h0000_0000 | (32'd1 << bit_index), 4'hf, entry_log2);
    base_write(offset, 32'h0000_0000, 4'hf, entry_log2);
    for (int strobes = 0; strobes < 16; strobes++) begin
      base_write(offset, 32'hffff_ffff, 4'(strobes), entry_log2);
      base_write(offset, 32'h0000_0000, 4'(strobes), entry_log2);
      base_write(offset, 32'h0000_ff00, 4'(strobes), entry_log2);
    end
    base_write(offset, 32'h0000_0000, 4'hf, entry_log2);
  endtask


  // HOST COUNT TASKS
  // The status port answers on the edge after the session is presented, like the engine's.
  task automatic check_counts(input int session, input int segments, input int bytes,
                              input int descriptors, input string what);
    @(posedge clk);
    status_session <= 6'(session);
    repeat (2) @(posedge clk);
    check(count_segments == segments && count_bytes == bytes && count_descriptors == descriptors,
          $sformatf("%s: session %0d HOST_SEGMENTS %0d HOST_BYTES %0d HOST_DESCRIPTORS %0d, expected %0d %0d %0d",
                    what, session, count_segments, count_bytes, count_descriptors, segments,
                    bytes, descriptors));
  endtask

  // An accepted active open, answered two edges after its request
  task automatic open_session(input int session);
    @(posedge clk);
    cmd_req   <= 1;
    cmd_wdata <= {16'd0, 2'd0, 6'(session), 5'd0, 3'd1};
    @(posedge clk);
    cmd_req <= 0;
    @(posedge clk);
    cmd_ack <= 1;
    @(posedge clk);
    cmd_ack <= 0;
  endtask

  // SESSION RESET ON A CHOSEN EDGE
  // 1 on the edge the segment header is taken, 2 while beats are read, 3 on the edge of the last
  // beat, 4 on the edge after the last beat. The strobe is raised at the falling edge, so it is
  // seen on the same rising edge as the handshake it is aimed at.
  int reset_phase = 0;
  int reset_target = 0;
  bit reset_done = 0;
  int beats_seen_in_phase = 0;
  bit last_beat_seen = 0;
  always @(negedge clk) begin
    eng_reset_stb <= 1'b0;
    if (reset_phase != 0 && !reset_done) begin
      case (reset_phase)
        1: if (seg_valid && seg_ready) reset_done = 1;
        2: if (dat_valid && dat_ready && !dat_last && beats_seen_in_phase >= 2) reset_done = 1;
        3: if (dat_valid && dat_ready && dat_last) reset_done = 1;
        default: if (last_beat_seen) reset_done = 1;
      endcase
      if (reset_done) begin
        eng_reset_stb <= 1'b1;
        eng_reset_session <= 6'(reset_target);
      end
    end
  end
  always @(posedge clk) begin
    if (reset_phase != 0 && dat_valid && dat_ready) begin
      beats_seen_in_phase++;
      if (dat_last) last_beat_seen = 1;
    end
  end

  task automatic session_reset_case(input int phase, input int index, input int session,
                                    input bit reopen, input int segments, input int descriptors,
                                    input int bytes);
    reset_phase = phase;
    reset_target = session;
    reset_done = 0;
    beats_seen_in_phase = 0;
    last_beat_seen = 0;
    put_descriptor(index, 64'h6100_0000 + 64'(index) * 64'h1000, 400, session);
    reg_write(12'h01c, 32'(index + 1));
    fork
      expect_segment(64'h6100_0000 + 64'(index) * 64'h1000, 400, session);
      if (reopen) begin
        wait (reset_done);
        @(posedge clk);
        if (phase <= 2) open_session(session);
      end
    join
    wait_cons(index + 1);
    check(reset_done, $sformatf("session reset phase %0d reached", phase));
    reset_phase = 0;
    check_counts(session, segments, bytes, descriptors,
                 $sformatf("session reset phase %0d reopen %0d", phase, reopen));
  endtask

  // REGISTER ACCESS ACROSS RST_BUS
  // Every access is answered on the edge after its request. One made while rst_bus is high gets
  // SLVERR, reads 0 and changes nothing.
  task automatic access_in_bus_reset(input bit write_access, input logic [11:0] offset,
                                     input int lead);
    int waited = 0;
    @(posedge clk);
    reg_req   <= 1;
    reg_we    <= write_access;
    reg_addr  <= 20'h80000 | offset;
    reg_wdata <= 32'h0000_0005;
    reg_wstrb <= 4'hf;
    repeat (lead) @(posedge clk);
    rst_bus <= 1;
    if (lead == 0) @(posedge clk);
    reg_req <= 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!dma_reg_ack && waited < 8);
    check(dma_reg_ack && waited == 1, $sformatf("access %h in rst_bus answered after %0d edges",
                                                offset, waited));
    check(dma_reg_err && dma_reg_rdata == 32'd0, $sformatf(
          "access %h in rst_bus: error %0d data %h", offset, dma_reg_err, dma_reg_rdata));
    rst_bus <= 0;
  endtask

  int releases = 0;
  always @(posedge clk) if (rx_release) releases++;

  initial begin
    logic [31:0] value;
    repeat (5) @(posedge clk);
    rst <= 0;
    rst_bus <= 0;

    // FIRST ACCESS AFTER RESET
    reg_read(12'h018, value);
    check(value == 1, "ring size reset value");
    reg_write(12'h0ff, 32'd0, 1);

    // RING BASE ALIGNMENT
    base_alignment(12'h010, 4);
    base_alignment(12'h030, 11);
    base_alignment(12'h050, 5);
    reg_write(12'h034, 32'hffff_ffff);
    reg_write(12'h034, 32'h0000_0000);
    check(base_refusals >= 4 + 11 + 5, $sformatf("%0d base writes refused", base_refusals));

    setup_rings();
    reg_write(12'h010, 32'd0, 1);  // base locked while enabled
    reg_write(12'h030, 32'h0000_0400, 1);  // locked and misaligned

    // TRANSMIT RING
    put_descriptor(0, 64'h5000_0000, 100, 3);
    put_descriptor(1, 64'h5000_0ff0, 300, 4);  // crosses a 4 KiB page
    put_descriptor(2, 64'h5000_2000, 1500, 5);  // longer than the MSS
    put_descriptor(3, 64'h5000_3008, 64, 6);  // misaligned
    put_descriptor(4, 64'h5000_4000, 1460, 63);
    reg_write(12'h01c, 32'd2);
    expect_segment(64'h5000_0000, 100, 3);
    expect_segment(64'h5000_0ff0, 300, 4);
    wait_cons(2);
    reg_write(12'h01c, 32'd5);
    expect_segment(64'h5000_4000, 1460, 63);
    wait_cons(5);
    reg_read(12'h004, value);
    check(value[1] == 1'b1, "descriptor error flag");

    // RECEIVE RING WITH BACKPRESSURE
    stall_percent = 60;
    send_rx(7, 200, 32'h1000);
    send_rx(8, 17, 32'h2000);
    send_rx(9, 1460, 32'h3000);
    do reg_read(12'h03c, value); while (value != 3);
    check_rx_entry(0, 7, 200, 32'h1000);
    check_rx_entry(1, 8, 17, 32'h2000);
    check_rx_entry(2, 9, 1460, 32'h3000);
    check(irq_rx, "receive interrupt");
    check(releases == 3, $sformatf("%0d RX FIFO releases for three entries", releases));

    // EVENTS, RING OF FOUR ENTRIES
    // Four H2C completions are already waiting, so only one more record fits.
    reg_write(12'h060, 32'd0);
    @(posedge clk);
    eng_evt_valid <= 1;
    eng_evt_session <= 12;
    eng_evt_state <= 4;
    @(posedge clk);
    eng_evt_valid <= 0;
    ins_rec_valid <= 1;
    @(posedge clk);
    ins_rec_valid <= 0;
    repeat (400) @(posedge clk);
    reg_read(12'h05c, value);
    check(value == 4, $sformatf("event ring holds four records, prod %0d", value));
    reg_read(12'h008, value);
    check(value >= 1, "dropped records counted");
    reg_read(12'h004, value);
    check(value[0], "drop flag set");
    check(mem_read(EVT_BASE) == 2, "first record is a completion");

    // RESET OF THE DMA ALONE DURING A PAYLOAD BURST
    stall_percent = 10;
    put_descriptor(5, 64'h6000_0000, 1024, 2);
    reg_write(12'h01c, 32'd6);
    wait (dat_valid);
    repeat (3) @(posedge clk);
    rst <= 1;
    repeat (4) @(posedge clk);
    rst <= 0;
    check(!quiet || read_queue.size() == 0, "stale read beats are drained before new reads");
    wait (quiet);
    check(orphan_cycles > 0, "the cut read burst was drained");
    orphan_cycles = 0;
    check(read_queue.size() == 0 && write_queue.size() == 0, "link idle when quiet");
    setup_rings();
    put_descriptor(0, 64'h7000_0000, 80, 1);
    reg_write(12'h01c, 32'd1);
    expect_segment(64'h7000_0000, 80, 1);

    // RESET DURING A RECEIVE WRITE BURST
    fork
      send_rx(10, 1000, 32'h4000);
      begin
        wait (wvalid && wready && u_iso.w_beats_reg > 4);
        repeat (2) @(posedge clk);
        rst <= 1;
        @(posedge clk);
        rst <= 0;
      end
    join_any
    disable fork;
    rx_valid <= 0;
    @(posedge clk);
    wait (quiet);
    check(orphan_cycles > 0, "the cut write burst was finished");
    check(write_queue.size() == 0, "open write burst finished with empty strobes");
    setup_rings();
    send_rx(11, 40, 32'h5000);
    do reg_read(12'h03c, value); while (value != 1);
    check_rx_entry(0, 11, 40, 32'h5000);

    // PAYLOAD READ ERROR
    // The beat with the error is flagged to the buffer, which drops the segment, and the
    // completion carries BUS_ERROR.
    error_address = 64'h5800_0040;
    put_descriptor(0, 64'h5800_0000, 200, 9);
    reg_write(12'h01c, 32'd1);
    expect_segment(64'h5800_0000, 200, 9);
    check(got_error_beats == 1, $sformatf("%0d beats flagged with a read error, 1 expected", got_error_beats));
    wait_cons(1);
    do reg_read(12'h05c, value); while (value != 1);
    check(mem_read(EVT_BASE) == 2 && mem_read(EVT_BASE + 2) == 3, "completion with BUS_ERROR");
    error_address = -1;

    // HOST COUNTS OF THE FIRST DESCRIPTORS
    // Every descriptor that finished counts for its session, and only the OK ones count as
    // segments. Counts were cleared by rst.
    check_counts(9, 0, 0, 1, "payload read error");
    check_counts(1, 0, 0, 0, "cleared by the second rst");
    check_counts(2, 0, 0, 0, "descriptor cut by rst");

    // DESCRIPTORS ACROSS RST_BUS
    // A fails with BUS_ERROR, B is kept, C is read when rst_bus rises. Software takes the first
    // two descriptors as finished and submits C again.
    error_address = 64'h5900_0000;
    put_descriptor(1, 64'h5900_0000, 64, 12);
    put_descriptor(2, 64'h5a00_0000, 96, 12);
    put_descriptor(3, 64'h5b00_0000, 1400, 12);
    reg_write(12'h01c, 32'd4);
    expect_segment(64'h5900_0000, 64, 12);
    expect_segment(64'h5a00_0000, 96, 12);
    wait (dat_valid && dat_ready);
    @(posedge clk);
    rst_bus <= 1;
    repeat (3) @(posedge clk);
    rst_bus <= 0;
    error_address = -1;
    check_counts(12, 1, 96, 2, "descriptors across rst_bus");
    wait (quiet);
    setup_rings();
    put_descriptor(0, 64'h5b00_0000, 1400, 12);
    reg_write(12'h01c, 32'd1);
    expect_segment(64'h5b00_0000, 1400, 12);
    wait_cons(1);
    check_counts(12, 2, 96 + 1400, 3, "descriptor submitted again");

    // DESCRIPTORS THAT FAIL BEFORE THEIR PAYLOAD
    // TOO_LONG and BAD_DESC count when the session is inside the block, and a session outside it
    // counts nowhere.
    put_descriptor(1, 64'h5c00_0000, 1500, 13);
    put_descriptor(2, 64'h5c00_1000, 0, 13);
    put_descriptor(3, 64'h5c00_2000, 64, 200);
    put_descriptor(4, 64'h5c00_3000, 32, 13);
    reg_write(12'h01c, 32'd5);
    expect_segment(64'h5c00_3000, 32, 13);
    wait_cons(5);
    check_counts(13, 1, 32, 3, "failed descriptors");
    check_counts(200 % 64, 0, 0, 0, "session outside the block");

    // AN OPEN CLEARS THE COUNTS
    open_session(13);
    check_counts(13, 0, 0, 0, "open");

    // SESSION RESET WHILE THE SEGMENT IS READ
    // A reset from the edge the header is taken up to the edge of the last beat drops the
    // segment from both counts, with or without an open before its last beat. A reset after the
    // last beat leaves the segment counted.
    stall_percent = 40;
    session_reset_case(1, 5, 20, 0, 0, 0, 0);
    session_reset_case(2, 6, 21, 1, 0, 0, 0);
    session_reset_case(2, 7, 22, 0, 0, 0, 0);
    session_reset_case(3, 8, 23, 0, 0, 0, 0);
    session_reset_case(4, 9, 24, 0, 1, 1, 400);
    session_reset_case(1, 10, 25, 1, 0, 0, 0);
    // a reset of another session changes nothing
    reset_phase = 2;
    reset_target = 27;
    reset_done = 0;
    beats_seen_in_phase = 0;
    put_descriptor(11, 64'h6200_0000, 400, 26);
    reg_write(12'h01c, 32'd12);
    expect_segment(64'h6200_0000, 400, 26);
    wait_cons(12);
    reset_phase = 0;
    check(reset_done, "reset of another session reached");
    check_counts(26, 1, 400, 1, "reset of another session");

    // REGISTER ACCESS ACROSS RST_BUS
    reg_write(12'h000, 32'd0, 0);
    reg_write(12'h018, 32'd3, 0);
    access_in_bus_reset(0, 12'h018, 0);
    access_in_bus_reset(1, 12'h018, 0);
    access_in_bus_reset(0, 12'h03c, 1);
    access_in_bus_reset(1, 12'h000, 1);
    access_in_bus_reset(0, 12'h0ff, 0);
    reg_read(12'h018, value);
    check(value == 1, $sformatf("ring size %0d after rst_bus and a write in it, 1 expected", value));
    reg_read(12'h000, value);
    check(value == 0, "control unchanged by a write in rst_bus");
    // the first access after rst_bus ends is served
    reg_write(12'h018, 32'd4, 0);
    reg_read(12'h018, value);
    check(value == 4, "first write after rst_bus");

    $display("PASS tb_mst_dma: %0d checks", checks);
    $finish;
  end

endmodule
