// Unit testbench of the DMA's receive and event ring writes with slow, erring host memory.
module tb_mst_dma_writes;

  localparam real CLK_PERIOD = 2.56;
  localparam int WATCHDOG_CYCLES = 3000000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_bus = 1'b1;
  always #(CLK_PERIOD / 2) clk = ~clk;

  int checks = 0;
  int failures = 0;
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("check failed: %s", what);
    end
  endtask

  // REGISTER OFFSETS, FROM THE INTERFACE DOCUMENT
  localparam logic [11:0] R_CONTROL = 12'h000;
  localparam logic [11:0] R_STATUS = 12'h004;
  localparam logic [11:0] R_EVT_DROPS = 12'h008;
  localparam logic [11:0] R_RX_BASE_LO = 12'h030;
  localparam logic [11:0] R_RX_BASE_HI = 12'h034;
  localparam logic [11:0] R_RX_SIZE = 12'h038;
  localparam logic [11:0] R_RX_PROD = 12'h03c;
  localparam logic [11:0] R_RX_CONS = 12'h040;
  localparam logic [11:0] R_EVT_BASE_LO = 12'h050;
  localparam logic [11:0] R_EVT_BASE_HI = 12'h054;
  localparam logic [11:0] R_EVT_SIZE = 12'h058;
  localparam logic [11:0] R_EVT_PROD = 12'h05c;
  localparam logic [11:0] R_EVT_CONS = 12'h060;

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
  logic awvalid, awready = 0, wlast, wvalid, wready = 0, bvalid = 0, bready;
  logic arvalid, arready = 0, rlast = 0, rvalid = 0, rready;
  logic [127:0] wdata, rdata = 0;
  logic [15:0] wstrb;
  logic [1:0] bresp = 0, rresp = 0;

  // RECEIVED PAYLOAD SOURCE
  logic rx_valid = 0, rx_ready, rx_last = 0;
  logic rx_release;
  logic [127:0] rx_data = 0;
  logic [15:0] rx_keep = 0;
  logic [5:0] rx_session = 0;
  logic [10:0] rx_len = 0;
  logic [31:0] rx_seq = 0;

  // EVENT SOURCES
  logic eng_evt_valid = 0;
  logic [5:0] eng_evt_session = 0;
  logic [3:0] eng_evt_state = 0;
  logic ins_rec_valid = 0, ins_rec_ready;
  logic [15:0] ins_rec_order_id = 0;
  logic [5:0] ins_rec_session = 0;
  logic [2:0] ins_rec_template = 0;
  logic [3:0] ins_rec_status = 0;
  logic [63:0] ins_rec_arm_ts = 0, ins_rec_first_ts = 0, ins_rec_last_ts = 0;
  logic irq_rx, irq_evt, irq_error;

  // Unused transmit side
  logic seg_valid, dat_valid, dat_last, dat_error;
  logic [5:0] seg_session, mss_session;
  logic [10:0] seg_len;
  logic [7:0] seg_flags;
  logic [127:0] dat_data;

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
      .dma_seg_ready   (1'b1),
      .dma_seg_session (seg_session),
      .dma_seg_len     (seg_len),
      .dma_seg_flags   (seg_flags),
      .dma_dat_valid   (dat_valid),
      .dma_dat_ready   (1'b1),
      .dma_dat_data    (dat_data),
      .dma_dat_last    (dat_last),
      .dma_dat_error   (dat_error),
      .dma_mss_session (mss_session),
      .dma_mss_value   (16'd1460),
      .rxf_c2h_valid   (rx_valid),
      .rxf_c2h_ready   (rx_ready),
      .rxf_c2h_data    (rx_data),
      .rxf_c2h_keep    (rx_keep),
      .rxf_c2h_last    (rx_last),
      .rxf_c2h_session (rx_session),
      .rxf_c2h_len     (rx_len),
      .rxf_c2h_seq     (rx_seq),
      .dma_rxf_release (rx_release),
      .eng_evt_valid   (eng_evt_valid),
      .eng_evt_session (eng_evt_session),
      .eng_evt_state   (eng_evt_state),
      .ins_rec_valid   (ins_rec_valid),
      .ins_rec_ready   (ins_rec_ready),
      .ins_rec_order_id(ins_rec_order_id),
      .ins_rec_session (ins_rec_session),
      .ins_rec_template(ins_rec_template),
      .ins_rec_status  (ins_rec_status),
      .ins_rec_arm_ts  (ins_rec_arm_ts),
      .ins_rec_first_ts(ins_rec_first_ts),
      .ins_rec_last_ts (ins_rec_last_ts),
      .irq_rx          (irq_rx),
      .irq_evt         (irq_evt),
      .irq_error       (irq_error)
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
  // Write data becomes visible only when its response is sent, as behind a posted-write
  // interconnect, so an index that runs ahead of its responses shows stale memory.
  byte unsigned memory[longint];
  int unsigned aw_stall_percent = 0;
  int unsigned w_stall_percent = 0;
  int unsigned latency_min = 0;
  int unsigned latency_max = 0;
  int unsigned error_percent = 0;

  typedef struct {
    longint address;
    int beats;
    int beats_seen;
    longint aw_cycle;
    longint due;
    bit error;
    logic [127:0] data[$];
    logic [15:0] strobe[$];
  } burst_t;

  burst_t bursts[$];  // accepted addresses, oldest first
  int w_index = 0;  // burst that takes the next W beat
  longint last_response = 0;
  int write_errors = 0;
  int aw_count = 0;
  int record_bursts_full = 0;
  int page_end_bursts = 0;  // record bursts of several records that end on a 4 KiB boundary
  int errors_by_kind[3];  // payload, header, records
  int max_open_seen = 0;

  function automatic byte unsigned mem_read(longint address);
    return memory.exists(address) ? memory[address] : 8'hee;
  endfunction

  // RING GEOMETRY, SET BY THE PROGRAMMING TASK
  longint rx_base;
  int rx_size_log2;
  longint evt_base;
  int evt_size_log2;
  bit rx_error_mark[int];  // receive slot whose payload got an error response

  function automatic bit in_rx_payload(longint address, output int slot);
    longint offset = address - rx_base;
    slot = int'(offset / 2048);
    return offset >= 0 && offset < (longint'(2048) << rx_size_log2) && offset % 2048 >= 16;
  endfunction

  always @(posedge clk) begin
    if (rst_bus) begin
      awready <= 0;
      wready <= 0;
      bvalid <= 0;
      bursts.delete();
      w_index = 0;
    end else begin
      // Response of the oldest burst, in order
      if (bvalid && bready) begin
        automatic burst_t done = bursts.pop_front();
        w_index--;
        for (int beat = 0; beat < done.beats; beat++)
        for (int lane = 0; lane < 16; lane++)
        if (done.strobe[beat][lane]) memory[done.address+16*beat+lane] = done.data[beat][8*lane+:8];
        bvalid <= 0;
        last_response = cycle;
      end else if (!bvalid && bursts.size() > 0 && bursts[0].beats_seen == bursts[0].beats &&
                   cycle >= bursts[0].due && cycle > last_response) begin
        bvalid <= 1;
        bresp  <= bursts[0].error ? ($urandom_range(1) ? 2'b10 : 2'b11) : 2'b00;
        if (bursts[0].error) begin
          int slot;
          write_errors++;
          if (in_rx_payload(bursts[0].address, slot)) begin
            rx_error_mark[slot] = 1;
            errors_by_kind[0]++;
          end else if (bursts[0].address >= evt_base &&
                       bursts[0].address < evt_base + (longint'(32) << evt_size_log2))
            errors_by_kind[2]++;
          else errors_by_kind[1]++;
        end
      end

      if (awvalid && awready) begin
        burst_t fresh;
        automatic int unsigned latency = $urandom_range(latency_max, latency_min);
        fresh.address = awaddr;
        fresh.beats = int'(awlen) + 1;
        fresh.beats_seen = 0;
        fresh.aw_cycle = cycle;
        fresh.due = cycle + latency;
        fresh.error = ($urandom_range(99) < error_percent);
        bursts.push_back(fresh);
        aw_count++;
        if (awaddr >= evt_base && awaddr < evt_base + (longint'(32) << evt_size_log2)) begin
          if (awlen == 15) record_bursts_full++;
          if (awlen > 1 && (awaddr + 16 * (longint'(awlen) + 1)) % 4096 == 0) page_end_bursts++;
        end
      end

      if (wvalid && wready) begin
        if (w_index >= bursts.size()) $error("W beat without an address");
        else begin
          bursts[w_index].data.push_back(wdata);
          bursts[w_index].strobe.push_back(wstrb);
          bursts[w_index].beats_seen++;
          if ((bursts[w_index].beats_seen == bursts[w_index].beats) != wlast) $error("WLAST out of place");
          if (bursts[w_index].beats_seen == bursts[w_index].beats) w_index++;
        end
      end

      if (bursts.size() - (bvalid && bready ? 1 : 0) > max_open_seen)
        max_open_seen = bursts.size() - (bvalid && bready ? 1 : 0);

      // The memory takes write data only behind an accepted address, which AXI allows.
      awready <= ($urandom_range(99) >= aw_stall_percent);
      wready  <= ($urandom_range(99) >= w_stall_percent) && (w_index < bursts.size());
    end
  end

  // REGISTER TASKS
  // One register access at a time, as software would make them.
  bit reg_busy = 0;

  task automatic reg_access(input logic [11:0] offset, input bit write, input logic [31:0] value,
                            output logic [31:0] read_value, output bit error);
    while (reg_busy) @(posedge clk);
    reg_busy = 1;
    @(posedge clk);
    reg_req   <= 1;
    reg_we    <= write;
    reg_addr  <= 20'h80000 | offset;
    reg_wdata <= value;
    reg_wstrb <= 4'hf;
    @(posedge clk);
    reg_req <= 0;
    do @(posedge clk); while (!dma_reg_ack);
    read_value = dma_reg_rdata;
    error = dma_reg_err;
    reg_busy = 0;
  endtask

  task automatic reg_write(input logic [11:0] offset, input logic [31:0] value);
    logic [31:0] unused;
    bit error;
    reg_access(offset, 1, value, unused, error);
    check(!error, $sformatf("write of %h answered with an error", offset));
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] value);
    bit error;
    reg_access(offset, 0, 0, value, error);
  endtask

  // REFERENCE OF WHAT THE RINGS MUST HOLD
  // Built from the interface document's entry and record formats, from the stimulus alone.
  typedef struct {
    int session;
    int length;
    int unsigned seq;
    int tag;  // payload byte i is byte_of(tag, i)
    bit again;  // offered again after a bus reset
  } entry_t;

  entry_t rx_sent[$];  // entries the source has handed over in full, oldest first
  int rx_checked = 0;  // entries read back from the ring since it was programmed
  int rx_cons = 0;
  int rx_flagged = 0;

  typedef logic [255:0] record_t;
  record_t state_made[$];  // state records made, oldest not yet matched first
  record_t order_made[$];
  int evt_cons = 0;
  int evt_read = 0;
  int evt_skipped = 0;  // records made but missing from the ring, which must be drops

  function automatic byte unsigned byte_of(int tag, int index);
    return 8'(tag * 37 + index * 11 + (index >> 8));
  endfunction

  function automatic record_t state_record(int session, int state);
    record_t value = '0;
    value[7:0] = 8'd1;
    value[15:8] = 8'(session);
    value[23:16] = 8'(state);
    return value;
  endfunction

  function automatic record_t order_record(int order_id);
    record_t value = '0;
    value[7:0] = 8'd3;
    value[15:8] = 8'(order_id % 64);
    value[23:16] = 8'(order_id % 16);
    value[31:24] = 8'(order_id % 8);
    value[47:32] = 16'(order_id);
    value[127:64] = 64'(order_id) * 1000 + 5;
    value[191:128] = 64'(order_id) * 1000 + 9;
    value[255:192] = 64'(order_id) * 1000 + 13;
    return value;
  endfunction

  // CONSUMER
  // Reads entries and records between the consumer and producer index, checks them against the
  // reference and hands the space back.
  task automatic consume_rx();
    logic [31:0] prod;
    reg_read(R_RX_PROD, prod);
    while (rx_cons != int'(prod[15:0])) begin
      int slot = rx_cons % (1 << rx_size_log2);
      longint entry = rx_base + 2048 * slot;
      entry_t expected;
      bit flag;
      if (rx_checked >= rx_sent.size()) begin
        $error("receive entry %0d announced before its payload was handed over", rx_cons);
        break;
      end
      expected = rx_sent[rx_checked];
      flag = rx_error_mark.exists(slot);
      check({mem_read(entry + 1), mem_read(entry)} == 16'(expected.length),
            $sformatf("entry %0d length", rx_cons));
      check(mem_read(entry + 2) == 8'(expected.session), $sformatf("entry %0d session", rx_cons));
      check(mem_read(entry + 3) == {7'd0, flag}, $sformatf("entry %0d flags %h, error seen %0d",
                                                            rx_cons, mem_read(entry + 3), flag));
      check({mem_read(entry + 7), mem_read(entry + 6), mem_read(entry + 5), mem_read(entry + 4)} ==
                expected.seq, $sformatf("entry %0d sequence", rx_cons));
      for (int i = 0; i < expected.length; i++)
      check(mem_read(entry + 16 + i) == byte_of(expected.tag, i),
            $sformatf("entry %0d payload byte %0d", rx_cons, i));
      if (flag) rx_flagged++;
      rx_error_mark.delete(slot);
      rx_checked++;
      rx_cons = (rx_cons + 1) % 65536;
    end
    reg_write(R_RX_CONS, rx_cons);
  endtask

  task automatic consume_events(input bit hand_back = 1);
    logic [31:0] prod;
    reg_read(R_EVT_PROD, prod);
    while (evt_cons != int'(prod[15:0])) begin
      longint at = evt_base + 32 * (evt_cons % (1 << evt_size_log2));
      record_t seen;
      bit found = 0;
      for (int i = 0; i < 32; i++) seen[8*i+:8] = mem_read(at + i);
      // Each source's records appear in the order made, and the ones passed over were dropped.
      if (seen[7:0] == 8'd1) begin
        while (state_made.size() > 0 && !found) begin
          if (state_made[0] == seen) found = 1;
          else evt_skipped++;
          void'(state_made.pop_front());
        end
      end else if (seen[7:0] == 8'd3) begin
        while (order_made.size() > 0 && !found) begin
          if (order_made[0] == seen) found = 1;
          else evt_skipped++;
          void'(order_made.pop_front());
        end
      end
      check(found, $sformatf("event record %0d (%h) was made and not yet seen", evt_cons, seen));
      evt_read++;
      evt_cons = (evt_cons + 1) % 65536;
    end
    if (hand_back) reg_write(R_EVT_CONS, evt_cons);
  endtask

  // RING PROGRAMMING
  task automatic program_rings(input longint rx_at, input int rx_log2, input longint evt_at,
                               input int evt_log2);
    rx_base = rx_at;
    rx_size_log2 = rx_log2;
    evt_base = evt_at;
    evt_size_log2 = evt_log2;
    rx_cons = 0;
    evt_cons = 0;
    rx_checked = 0;
    rx_error_mark.delete();
    reg_write(R_CONTROL, 32'd0);
    reg_write(R_RX_BASE_LO, rx_at[31:0]);
    reg_write(R_RX_BASE_HI, rx_at[63:32]);
    reg_write(R_RX_SIZE, rx_log2);
    reg_write(R_EVT_BASE_LO, evt_at[31:0]);
    reg_write(R_EVT_BASE_HI, evt_at[63:32]);
    reg_write(R_EVT_SIZE, evt_log2);
    reg_write(R_RX_CONS, 0);
    reg_write(R_EVT_CONS, 0);
    reg_write(R_CONTROL, 32'd6);
  endtask

  // RECEIVED PAYLOAD SOURCE
  // Entries wait in a queue and leave beat by beat with random gaps, as from the RX FIFO. An
  // entry taken whole is held until the DMA releases it. A bus reset withdraws the beat on
  // offer and puts the held entries back at the head of the queue, in order, so the entry cut
  // and every held one are offered again from their first beat. rst empties both.
  int rx_tag = 0;
  int unsigned rx_gap_percent = 20;
  entry_t rx_queue[$];
  entry_t rx_held[$];  // taken whole, not yet released
  int rx_taken = 0;  // beats of the queue head taken
  int rx_retired = 0;  // entries taken whole the first time or emptied by rst
  int rx_requeued = 0;  // held entries put back by a bus reset
  int rx_last_released = -1;  // tag of the entry released last
  bit rx_room_limit = 0;  // entries enter the queue only while the RX FIFO has room

  localparam int FIFO_ROWS = 512;
  localparam int FIFO_SLOTS = 32;

  function automatic int rows_of(entry_t entry);
    return (entry.length + 31) / 32;
  endfunction

  function automatic bit fifo_room(int length);
    int rows = (length + 31) / 32;
    foreach (rx_queue[i]) rows += rows_of(rx_queue[i]);
    foreach (rx_held[i]) rows += rows_of(rx_held[i]);
    return rows <= FIFO_ROWS && rx_queue.size() + rx_held.size() < FIFO_SLOTS;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      foreach (rx_queue[i]) if (!rx_queue[i].again) rx_retired++;
      rx_queue.delete();
      rx_held.delete();
      rx_taken = 0;
      rx_valid <= 0;
      rx_last <= 0;
    end else begin
      if (rx_valid && rx_ready) begin
        if (rst_bus) $error("receive beat taken in a bus reset");
        rx_taken++;
        if (rx_taken == (rx_queue[0].length + 15) / 16) begin
          rx_sent.push_back(rx_queue[0]);
          rx_held.push_back(rx_queue[0]);
          if (!rx_queue[0].again) rx_retired++;
          void'(rx_queue.pop_front());
          rx_taken = 0;
        end
      end
      if (rx_release) begin
        if (rx_held.size() == 0) $error("release with no entry held");
        else begin
          rx_last_released = rx_held[0].tag;
          void'(rx_held.pop_front());
        end
      end

      if (rst_bus) begin
        for (int i = rx_held.size() - 1; i >= 0; i--) begin
          automatic entry_t back = rx_held[i];
          back.again = 1;
          rx_queue.push_front(back);
          rx_requeued++;
        end
        rx_held.delete();
        rx_taken = 0;
        rx_valid <= 0;
        rx_last  <= 0;
      end else if (!rx_valid || rx_ready) begin
        // A beat on offer stays until it is taken.
        if (rx_queue.size() > 0 && $urandom_range(99) >= rx_gap_percent) begin
          automatic entry_t head = rx_queue[0];
          automatic int beats = (head.length + 15) / 16;
          rx_valid <= 1;
          rx_session <= 6'(head.session);
          rx_len <= 11'(head.length);
          rx_seq <= head.seq;
          for (int lane = 0; lane < 16; lane++)
          rx_data[8*lane+:8] <= (16 * rx_taken + lane < head.length) ?
              byte_of(head.tag, 16 * rx_taken + lane) : 8'h00;
          rx_keep <= (rx_taken == beats - 1 && head.length % 16 != 0) ?
              16'((1 << (head.length % 16)) - 1) : 16'hffff;
          rx_last <= (rx_taken == beats - 1);
        end else begin
          rx_valid <= 0;
          rx_last  <= 0;
        end
      end
    end
  end

  // Returns once the entry's last beat is taken.
  task automatic send_rx(input int session, input int length, input int unsigned seq);
    int tag;
    while (rx_room_limit && !fifo_room(length)) @(posedge clk);
    tag = rx_tag++;
    rx_queue.push_back('{session, length, seq, tag, 1'b0});
    while (rx_retired <= tag) @(posedge clk);
  endtask

  function automatic int random_length();
    case ($urandom_range(7))
      0: return 1;
      1: return 16 * $urandom_range(1, 127);
      2: return 2032;
      3: return $urandom_range(1, 64);
      default: return $urandom_range(1, 2032);
    endcase
  endfunction

  // EVENT SOURCES
  int state_count = 0;
  int order_count = 0;

  task automatic send_state();
    int session = state_count % 64;
    int state = (state_count / 64) % 16;
    state_count++;
    @(posedge clk);
    eng_evt_valid <= 1;
    eng_evt_session <= 6'(session);
    eng_evt_state <= 4'(state);
    state_made.push_back(state_record(session, state));
    @(posedge clk);
    eng_evt_valid <= 0;
  endtask

  task automatic send_order();
    int order_id = order_count++;
    @(posedge clk);
    ins_rec_valid <= 1;
    ins_rec_order_id <= 16'(order_id);
    ins_rec_session <= 6'(order_id % 64);
    ins_rec_template <= 3'(order_id % 8);
    ins_rec_status <= 4'(order_id % 16);
    ins_rec_arm_ts <= 64'(order_id) * 1000 + 5;
    ins_rec_first_ts <= 64'(order_id) * 1000 + 9;
    ins_rec_last_ts <= 64'(order_id) * 1000 + 13;
    order_made.push_back(order_record(order_id));
    do @(posedge clk); while (!ins_rec_ready);
    ins_rec_valid <= 0;
  endtask

  // INSTRUMENTATION RECORD QUEUE
  // Four places in front of an output register, as the specification's instrumentation holds.
  // A record that finds the four places taken is lost and counted here.
  int instr_lost = 0;
  int instr_made = 0;
  record_t instr_queue[$];
  bit instr_on = 0;

  task automatic instr_offer(input int order_id);
    instr_made++;
    if (instr_queue.size() < 4) instr_queue.push_back(order_record(order_id));
    else instr_lost++;
  endtask

  always @(posedge clk) begin
    if (instr_on) begin
      if (!ins_rec_valid || ins_rec_ready) begin
        if (instr_queue.size() > 0) begin
          automatic record_t next = instr_queue.pop_front();
          ins_rec_valid <= 1;
          ins_rec_order_id <= next[47:32];
          ins_rec_session <= next[13:8];
          ins_rec_status <= next[19:16];
          ins_rec_template <= next[26:24];
          ins_rec_arm_ts <= next[127:64];
          ins_rec_first_ts <= next[191:128];
          ins_rec_last_ts <= next[255:192];
          order_made.push_back(next);
        end else begin
          ins_rec_valid <= 0;
        end
      end
    end
  end

  // PHASES
  task automatic wait_open(input int count);
    while (bursts.size() < count) @(posedge clk);
  endtask

  task automatic drain_and_check(input string phase);
    int guard = 0;
    do begin
      repeat (200) @(posedge clk);
      consume_rx();
      consume_events();
      guard++;
    end while ((bursts.size() != 0 || rx_checked != rx_sent.size() ||
                (state_made.size() + order_made.size() > 0 && guard < 40)) && guard < 100);
    check(rx_checked == rx_sent.size(), $sformatf("%s: %0d entries read back, %0d handed over", phase,
                                                  rx_checked, rx_sent.size()));
  endtask

  task automatic check_drops(input string phase, input int drops_before);
    logic [31:0] drops;
    evt_skipped += state_made.size() + order_made.size();
    state_made.delete();
    order_made.delete();
    reg_read(R_EVT_DROPS, drops);
    check(int'(drops) - drops_before == evt_skipped,
          $sformatf("%s: %0d records missing from the ring, %0d counted as dropped", phase,
                    evt_skipped, int'(drops) - drops_before));
    evt_skipped = 0;
  endtask

  task automatic check_write_error_flag(input string phase, input bit expected);
    logic [31:0] status;
    reg_read(R_STATUS, status);
    check(status[3] == expected, $sformatf("%s: STATUS bit 3 is %0d", phase, status[3]));
    check(irq_error == (expected | status[0] | status[1]), $sformatf("%s: error interrupt", phase));
    reg_write(R_STATUS, 32'h0000_000f);
    reg_read(R_STATUS, status);
    check(status[3] == 0, $sformatf("%s: STATUS bit 3 clears", phase));
  endtask

  // The traffic of one phase: entries and records interleaved at random.
  // The consumer stops between its register accesses, so that none is cut off with the bus held.
  task automatic random_traffic(input int entries, input int states, input int orders);
    bit sources_done = 0;
    fork
      begin
        fork
          for (int i = 0; i < entries; i++) begin
            send_rx($urandom_range(63), random_length(), $urandom());
            repeat ($urandom_range(20)) @(posedge clk);
          end
          for (int i = 0; i < states; i++) begin
            send_state();
            repeat ($urandom_range(200, 1)) @(posedge clk);
          end
          for (int i = 0; i < orders; i++) begin
            send_order();
            repeat ($urandom_range(40, 1)) @(posedge clk);
          end
        join
        sources_done = 1;
      end
      while (!sources_done) begin
        for (int i = 0; i < 300 && !sources_done; i++) @(posedge clk);
        if (!sources_done) begin
          consume_rx();
          consume_events();
        end
      end
    join
  endtask

  int drops_base = 0;

  task automatic read_drops(output int value);
    logic [31:0] drops;
    reg_read(R_EVT_DROPS, drops);
    value = int'(drops);
  endtask

  // ORDER RECORD RATE AGAINST THE WRITE ROUND TRIP
  // One order per 10.5 cycles through the instrumentation's four places, with memory that
  // answers every burst a fixed number of cycles after its address.
  int sweep_latency[] = '{100, 300, 500, 600, 625, 640, 650, 660, 670, 680, 700, 800, 1000};
  localparam int SWEEP_ORDERS = 2000;
  localparam int STATED_BOUND = 625;  // the specification's figure

  task automatic sweep();
    int bound = 0;
    bit lost_below = 0;
    $display("order records at one per 10.5 cycles against the write round trip");
    $display("  round trip  made  lost at instrumentation  dropped by DMA  full bursts");
    foreach (sweep_latency[point]) begin
      int drops_before;
      int drops_after;
      int full_before = record_bursts_full;
      int lost;
      read_drops(drops_before);
      latency_min = sweep_latency[point];
      latency_max = sweep_latency[point];
      instr_lost = 0;
      instr_made = 0;
      for (int i = 0; i < SWEEP_ORDERS; i++) begin
        @(posedge clk);
        instr_offer(order_count++);
        repeat ((i % 2 == 0) ? 9 : 10) @(posedge clk);
        if (i % 256 == 255) fork consume_events(); join_none
      end
      while (instr_queue.size() > 0 || ins_rec_valid) @(posedge clk);
      drain_and_check($sformatf("sweep %0d", sweep_latency[point]));
      lost = instr_lost;
      check_drops($sformatf("sweep %0d", sweep_latency[point]), drops_before);
      read_drops(drops_after);
      $display("  %10d  %4d  %23d  %14d  %11d", sweep_latency[point], instr_made, lost,
               drops_after - drops_before, record_bursts_full - full_before);
      if (lost == 0 && !lost_below) bound = sweep_latency[point];
      else lost_below = 1;
      if (sweep_latency[point] <= STATED_BOUND)
        check(lost == 0, $sformatf("records lost at a %0d-cycle round trip", sweep_latency[point]));
    end
    $display("every order record kept up to a write round trip of %0d cycles", bound);
  endtask

  // A reset under traffic once eight bursts are open. Entries and records made before it are
  // gone with the ring that held them.
  task automatic reset_with_bursts_open(input bit bus);
    int guard = 0;
    fork
      random_traffic(30, 30, 30);
    join_none
    while (bursts.size() < 8 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(bursts.size() == 8, $sformatf("%0d bursts open before the reset", bursts.size()));
    if (bus) rst_bus <= 1;
    else rst <= 1;
    @(negedge clk);
    if (bus) check(!awvalid && !wvalid && !bready && !d_awready && !d_wready, "link closed in bus reset");
    repeat (3) @(posedge clk);
    disable fork;
    rst_bus <= 0;
    rst <= 0;
    reg_req <= 0;
    reg_busy = 0;
    eng_evt_valid <= 0;
    ins_rec_valid <= 0;
    @(posedge clk);
    rx_sent.delete();
    state_made.delete();
    order_made.delete();
    evt_skipped = 0;
  endtask

  // RECEIVE RATE AGAINST THE WRITE ROUND TRIP
  // Entries of 1,460 bytes back to back, with memory that answers every burst a fixed number
  // of cycles after its address. The rate counts from the first beat of the 9th entry to the
  // last beat of the 40th, so the ring's start is left out. The first column has a source of
  // any depth. The second takes an entry only while the RX FIFO's 512 rows and 32 slots have
  // room for it, with every entry held there until its header write is answered.
  int rate_latency[] = '{0, 100, 200, 250, 300, 500, 1000};
  localparam int RATE_ENTRIES = 40;
  localparam int RATE_WARMUP = 8;
  localparam int RATE_BYTES = 1460;
  localparam real LINE_GBPS = 25.0;

  task automatic rx_rate_point(input int latency, input bit room, output real gbps);
    longint start = 0;
    latency_min = latency;
    latency_max = latency;
    rx_room_limit = room;
    fork
      for (int i = 0; i < RATE_ENTRIES; i++) begin
        if (i == RATE_WARMUP) start = cycle;
        send_rx(i % 64, RATE_BYTES, 32'(i * RATE_BYTES));
      end
      forever begin
        repeat (100) @(posedge clk);
        consume_rx();
      end
    join_any
    disable fork;
    reg_busy = 0;
    reg_req <= 0;
    gbps = real'(RATE_BYTES * (RATE_ENTRIES - RATE_WARMUP) * 8) / (real'(cycle - start) * CLK_PERIOD);
    drain_and_check($sformatf("receive rate %0d%s", latency, room ? " with FIFO room" : ""));
    rx_room_limit = 0;
  endtask

  task automatic rx_rate();
    $display("receive payload rate against the write round trip, %0d-byte entries", RATE_BYTES);
    $display("  round trip  Gb/s  Gb/s within the RX FIFO");
    rx_gap_percent = 0;
    foreach (rate_latency[point]) begin
      real free_gbps;
      real room_gbps;
      rx_rate_point(rate_latency[point], 0, free_gbps);
      rx_rate_point(rate_latency[point], 1, room_gbps);
      $display("  %10d  %4.1f  %4.1f", rate_latency[point], free_gbps, room_gbps);
      if (rate_latency[point] <= 100)
        check(free_gbps >= LINE_GBPS, $sformatf("%0.1f Gb/s at a %0d-cycle round trip", free_gbps,
                                                rate_latency[point]));
    end
  endtask

  // BUS RESET IN ONE PHASE OF A RECEIVE ENTRY
  // A 600-byte entry of 38 beats is cut by rst_bus once the given number of its beats are taken,
  // and with on_offer set, while the next one is on offer. CUT_HEADER waits for the address of
  // its header write and CUT_RELEASED for its release. The source offers again every entry that
  // is not released, so the new ring must hold it, whole and first, unless it was released,
  // followed by the three entries queued behind it.
  localparam int CUT_LENGTH = 600;
  localparam int CUT_BEATS = 38;
  localparam int CUT_HEADER = 39;
  localparam int CUT_RELEASED = 40;

  function automatic bit rx_header_at(longint address);
    longint offset = address - rx_base;
    return offset >= 0 && offset < (longint'(2048) << rx_size_log2) && offset % 2048 == 0;
  endfunction

  task automatic bus_reset_in_entry(input int cut, input bit on_offer);
    string phase = (cut == CUT_HEADER) ? "header issued, not answered" :
        (cut == CUT_RELEASED) ? "entry released" :
        $sformatf("cut after %0d beats%s", cut, on_offer ? ", next beat on offer" : "");
    int requeued_before = rx_requeued;
    int tag = rx_tag;
    bit released;
    int expected;
    logic [31:0] value;
    fork
      send_rx(1, CUT_LENGTH, 32'h1000);
    join_none
    if (cut == CUT_HEADER) begin
      do @(negedge clk); while (rx_retired <= tag);
      do @(negedge clk); while (!(awvalid && awready && rx_header_at(awaddr)));
    end else if (cut == CUT_RELEASED) begin
      do @(negedge clk); while (rx_last_released != tag);
    end else if (cut == CUT_BEATS) begin
      do @(negedge clk); while (rx_retired <= tag);
    end else begin
      do @(negedge clk); while (rx_retired != tag || rx_taken != cut || (on_offer && !rx_valid));
    end
    released = rx_last_released == tag;
    rst_bus <= 1;
    repeat (3) @(posedge clk);
    rst_bus <= 0;
    disable fork;

    // The old ring is gone, and the new one starts with the entries offered again.
    @(posedge clk);
    rx_sent.delete();
    fork
      begin
        send_rx(2, 100, 32'h2000);
        send_rx(3, 2032, 32'h3000);
        send_rx(4, 1, 32'h4000);
      end
    join_none
    program_rings(64'h8_0000_0000, 2, 64'h9_0000_0fc0, 2);
    drain_and_check(phase);
    expected = released ? 3 : 4;
    reg_read(R_RX_PROD, value);
    check(value == expected, $sformatf("%s: RX_PROD %0d, %0d expected", phase, value, expected));
    check(rx_queue.size() == 0 && rx_held.size() == 0,
          $sformatf("%s: %0d entries left at the source", phase, rx_queue.size() + rx_held.size()));
    check(released == (cut == CUT_RELEASED), $sformatf("%s: entry released before the reset %0d",
                                                       phase, released));
    check(rx_requeued - requeued_before == (cut >= CUT_BEATS && !released),
          $sformatf("%s: %0d entries held at the reset", phase, rx_requeued - requeued_before));
  endtask

  // CONSUMER WRITE THAT FREES A FULL EVENT RING
  // The event ring of four records is full, and a state record reaches the writer a few cycles
  // before or after the EVT_CONS write that frees it. A record that reaches the writer in a cycle
  // in which the writer's consumer index input already shows the new value finds room.
  task automatic cons_write_meets_record();
    bit edge_case_seen = 0;
    for (int offset = -3; offset <= 3; offset++) begin
      logic [31:0] value;
      int drops_before;
      int drops_after;
      int new_cons;
      longint arrive = -1;  // first cycle with the record at the writer
      longint freed = -1;  // first cycle with the new consumer index at the writer
      bit kept;

      for (int i = 0; i < 4; i++) send_state();
      do reg_read(R_EVT_PROD, value); while (16'(value) != 16'(evt_cons + 4));
      consume_events(0);
      new_cons = evt_cons;
      read_drops(drops_before);
      fork
        begin
          if (offset > 0) repeat (offset) @(posedge clk);
          send_state();
        end
        begin
          if (offset < 0) repeat (-offset) @(posedge clk);
          reg_write(R_EVT_CONS, new_cons);
        end
        while (arrive < 0 || freed < 0) begin
          @(posedge clk);
          if (arrive < 0 && dut.u_c2h.s_evt_valid) arrive = cycle;
          if (freed < 0 && dut.u_c2h.evt_cons == 16'(new_cons)) freed = cycle;
        end
      join
      repeat (200) @(posedge clk);

      kept = arrive >= freed;
      if (arrive == freed) edge_case_seen = 1;
      reg_read(R_EVT_PROD, value);
      read_drops(drops_after);
      check(16'(value) == 16'(new_cons + kept), $sformatf(
            "record %0d cycles after the new index: EVT_PROD %0d, %0d expected", arrive - freed,
            16'(value), 16'(new_cons + kept)));
      check(drops_after - drops_before == !kept, $sformatf(
            "record %0d cycles after the new index: %0d drops counted", arrive - freed,
            drops_after - drops_before));
      consume_events();
    end
    check(edge_case_seen, "a record reached the writer in the first cycle of the new index");
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] value;
    automatic bit sweep_only = $test$plusargs("SWEEP");
    repeat (5) @(posedge clk);
    rst <= 0;
    rst_bus <= 0;

    // Event ring of 16 records across a 4 KiB page at record 5, receive ring of four entries
    program_rings(64'h2_0000_0000, 2, 64'h3_0000_0f60, 4);
    read_drops(drops_base);

    if ($test$plusargs("RX_RATE")) begin
      program_rings(64'h2_0000_0000, 6, 64'h3_0000_0f60, 4);
      rx_rate();
      $display("%s tb_mst_dma_writes receive rate: %0d checks, %0d failed", failures ? "FAIL" : "PASS",
               checks, failures);
      $finish;
    end

    if (sweep_only) begin
      program_rings(64'h2_0000_0000, 2, 64'h3_0000_0f60, 12);
      instr_on = 1;
      sweep();
      $display("%s tb_mst_dma_writes sweep: %0d checks, %0d failed", failures ? "FAIL" : "PASS", checks,
               failures);
      $finish;
    end

    // FAST MEMORY, INTERLEAVED ENTRIES AND RECORDS
    random_traffic(12, 10, 10);
    drain_and_check("fast");
    check_drops("fast", drops_base);
    check_write_error_flag("fast", 0);

    // STATE EVENTS EVERY CYCLE WITH THE EVENT RING OFF
    // The writer drops one record a cycle and the full source queue drops the rest, often on
    // the same edge, and every one of them is counted.
    read_drops(drops_base);
    reg_write(R_CONTROL, 32'd2);
    w_stall_percent = 50;
    fork
      send_rx(5, 2032, 32'h0001_0000);
      begin
        repeat (10) @(posedge clk);
        for (int i = 0; i < 300; i++) begin
          eng_evt_valid <= 1;
          eng_evt_session <= 6'(i);
          eng_evt_state <= 4'(i);
          @(posedge clk);
        end
        eng_evt_valid <= 0;
      end
    join
    w_stall_percent = 0;
    repeat (20) @(posedge clk);
    read_drops(value);
    check(int'(value) - drops_base == 300, $sformatf("%0d of 300 records counted as dropped with the ring off",
                                                     int'(value) - drops_base));
    reg_write(R_CONTROL, 32'd6);
    drain_and_check("ring off");

    // SLOW AND RANDOM RESPONSES, RANDOM READY
    latency_min = 0;
    latency_max = 1000;
    aw_stall_percent = 40;
    w_stall_percent = 40;
    read_drops(drops_base);
    random_traffic(40, 60, 60);
    drain_and_check("slow");
    check_drops("slow", drops_base);
    check(max_open_seen == 8, $sformatf("%0d bursts open at most, 8 expected", max_open_seen));
    check_write_error_flag("slow", 0);

    // ERROR RESPONSES ON PAYLOAD, HEADER AND RECORD WRITES
    latency_max = 300;
    error_percent = 15;
    write_errors = 0;
    rx_flagged = 0;
    read_drops(drops_base);
    // Rounds go on, up to four, until every kind of burst has drawn an error.
    for (int round = 0; round < 4; round++) begin
      random_traffic(40, 40, 40);
      drain_and_check("errors");
      if (errors_by_kind[0] > 0 && errors_by_kind[1] > 0 && errors_by_kind[2] > 0 && rx_flagged > 0)
        break;
    end
    check_drops("errors", drops_base);
    check(write_errors > 0 && rx_flagged > 0, $sformatf("%0d error responses, %0d entries flagged",
                                                        write_errors, rx_flagged));
    check(errors_by_kind[0] > 0 && errors_by_kind[1] > 0 && errors_by_kind[2] > 0,
          $sformatf("error responses on payload %0d, header %0d, record %0d bursts",
                    errors_by_kind[0], errors_by_kind[1], errors_by_kind[2]));
    check_write_error_flag("errors", 1);
    error_percent = 0;

    // BUS RESET WITH EIGHT BURSTS OPEN
    latency_min = 800;
    latency_max = 1000;
    aw_stall_percent = 0;
    w_stall_percent = 0;
    reset_with_bursts_open(1);
    check(quiet && bursts.size() == 0, "nothing open after the bus reset");
    reg_read(R_RX_SIZE, value);
    check(value == 1, "receive ring size back at its reset value");
    reg_read(R_RX_PROD, value);
    check(value == 0, "receive producer index back at 0");
    latency_min = 0;
    latency_max = 400;
    // Rings whose slots carry into address bit 27 (receive) and bit 21 (events)
    program_rings(64'h4_07ff_f000, 3, 64'h5_001f_ff60, 5);
    read_drops(drops_base);
    random_traffic(16, 16, 16);
    drain_and_check("after bus reset");
    check_drops("after bus reset", drops_base);

    // BUS RESET IN THE MIDDLE OF A RECEIVE ENTRY
    // The first beat on offer, after the first beat, at a burst boundary, after 20 beats, the
    // last beat on offer with s_rx_last, and after the last beat
    aw_stall_percent = 30;
    w_stall_percent = 30;
    bus_reset_in_entry(0, 1);
    bus_reset_in_entry(1, 0);
    bus_reset_in_entry(16, 0);
    bus_reset_in_entry(20, 0);
    bus_reset_in_entry(CUT_BEATS - 1, 0);
    bus_reset_in_entry(CUT_BEATS - 1, 1);
    bus_reset_in_entry(CUT_BEATS, 0);
    latency_min = 100;
    bus_reset_in_entry(CUT_HEADER, 0);
    latency_min = 0;
    bus_reset_in_entry(CUT_RELEASED, 0);

    // CONSUMER WRITE THAT FREES A FULL EVENT RING
    aw_stall_percent = 0;
    w_stall_percent = 0;
    latency_max = 50;
    read_drops(drops_base);
    cons_write_meets_record();
    check_drops("consumer write", drops_base);

    // DMA RESET ALONE WITH EIGHT BURSTS OPEN
    // The isolation stage finishes the open bursts before the new DMA starts.
    latency_min = 600;
    latency_max = 900;
    reset_with_bursts_open(0);
    check(!quiet, "old bursts still open after the DMA reset");
    wait (quiet);
    check(bursts.size() == 0, "every old burst answered before the link is quiet");
    latency_min = 0;
    latency_max = 1000;
    aw_stall_percent = 30;
    w_stall_percent = 30;
    program_rings(64'h6_0000_0000, 2, 64'h7_0000_0f00, 3);
    read_drops(drops_base);
    random_traffic(16, 16, 16);
    drain_and_check("after DMA reset");
    check_drops("after DMA reset", drops_base);

    check(page_end_bursts > 0, "a record burst of several records ends on a 4 KiB boundary");
    $display("%s tb_mst_dma_writes: %0d checks, %0d failed, %0d bursts", failures ? "FAIL" : "PASS",
             checks, failures, aw_count);
    $finish;
  end

endmodule
