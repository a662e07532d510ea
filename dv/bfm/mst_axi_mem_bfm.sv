module mst_axi_mem_bfm #(
    parameter integer ID_W   = 4,
    parameter integer ADDR_W = 64,
    parameter integer DATA_W = 128
) (
    input  logic              clk,
    input  logic              rst,

    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awvalid,
    output logic              awready,
    input  logic [DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic              wlast,
    input  logic              wvalid,
    output logic              wready,
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    output logic              bvalid,
    input  logic              bready,
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arvalid,
    output logic              arready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  localparam integer BYTES = DATA_W / 8;

  // KNOBS
  int ready_percent   = 100;   // chance that a ready is high in a cycle
  int read_latency    = 8;     // edges from AR acceptance to the first R beat
  int write_latency   = 2;     // edges from the last W beat to B
  bit commit_at_response;      // written bytes appear in memory only when their B is given
  int rvalid_percent  = 100;

  // Error responses. A read beat or a write burst that touches [lo, hi) is answered with the given
  // response, and an erroring write burst stores nothing.
  longint unsigned read_error_lo, read_error_hi;
  bit [1:0]        read_error_resp = 2'b10;
  longint unsigned write_error_lo, write_error_hi;
  bit [1:0]        write_error_resp = 2'b10;
  int              read_errors_given;
  int              write_errors_given;

  function automatic bit in_range(longint unsigned first, longint unsigned bytes, longint unsigned lo,
                                  longint unsigned hi);
    return first < hi && first + bytes > lo;
  endfunction

  // STORAGE
  bit [7:0] mem[longint unsigned];
  int       protocol_errors;
  int       expect_errors;   // provoked by a self-test, counted but not reported as errors

  function automatic void report(string what);
    protocol_errors++;
    if (expect_errors > 0) begin
      expect_errors--;
      $display("axi mem: expected: %s", what);
    end else $error("axi mem: %s", what);
  endfunction
  int       writes;
  int       reads;
  int       open_writes;         // write bursts from AW to B
  int       open_writes_max;
  int       write_burst_beats_max;

  function automatic bit [7:0] peek(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void poke(longint unsigned addr, bit [7:0] value);
    mem[addr] = value;
  endfunction

  function automatic void check_burst(logic [ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                      logic [1:0] burst, string channel);
    longint unsigned first, last;
    if (burst != 2'b01 || size != 3'($clog2(BYTES))) begin
      report($sformatf("%s burst type %0d size %0d, INCR of %0d bytes expected", channel, burst, size, BYTES));
    end
    first = addr;
    last = addr + (longint'(len) + 1) * BYTES - 1;
    if ((first >> 12) != (last >> 12)) begin
      report($sformatf("%s burst at %h crosses a 4 KiB boundary", channel, addr));
    end
    if ((longint'(len) + 1) * BYTES > 256) begin
      report($sformatf("%s burst of %0d beats is longer than 256 bytes", channel, len + 1));
    end
  endfunction

  function automatic bit chance(int percent);
    return (percent >= 100) || ($urandom_range(99) < percent);
  endfunction

  // WRITE CHANNELS

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int                beats;
    bit [1:0]          resp;
  } burst_t;

  burst_t  aw_queue[$];
  int      w_beat;
  typedef struct {
    logic [ID_W-1:0] id;
    longint          due;
    bit [1:0]        resp;
    int              serial;
  } resp_t;
  resp_t   b_queue[$];
  longint  now;

  // Bytes of bursts that wait for their response, oldest burst first
  typedef struct {
    int              serial;
    longint unsigned addr;
    bit [7:0]        data;
  } staged_t;
  staged_t staged[$];
  int      bursts_taken;

  function automatic void release_burst(int serial);
    while (staged.size() > 0 && staged[0].serial == serial) begin
      mem[staged[0].addr] = staged[0].data;
      void'(staged.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_queue.delete();
      b_queue.delete();
      staged.delete();
      open_writes = 0;
      w_beat = 0;
      now = 0;
    end else begin
      now++;
      if (awvalid && awready) begin
        burst_t b;
        check_burst(awaddr, awlen, awsize, awburst, "write");
        b.id = awid;
        b.addr = awaddr;
        b.beats = awlen + 1;
        b.resp = in_range(awaddr, (longint'(awlen) + 1) * BYTES, write_error_lo, write_error_hi) ? write_error_resp : 2'b00;
        if (b.resp != 2'b00) write_errors_given++;
        aw_queue.push_back(b);
        open_writes++;
        if (open_writes > open_writes_max) open_writes_max = open_writes;
        if (b.beats > write_burst_beats_max) write_burst_beats_max = b.beats;
      end
      if (wvalid && wready) begin
        if (aw_queue.size() == 0) begin
          report("W beat before its AW");
        end else begin
          for (int i = 0; i < BYTES; i++)
            if (wstrb[i] && aw_queue[0].resp == 2'b00) begin
              if (commit_at_response) staged.push_back('{bursts_taken, aw_queue[0].addr + w_beat * BYTES + i, wdata[8*i+:8]});
              else mem[aw_queue[0].addr + w_beat * BYTES + i] = wdata[8*i+:8];
            end
          w_beat++;
          if (wlast != (w_beat == aw_queue[0].beats)) begin
            report($sformatf("WLAST on beat %0d of %0d", w_beat, aw_queue[0].beats));
          end
          if (w_beat == aw_queue[0].beats) begin
            resp_t r;
            r.id = aw_queue[0].id;
            r.due = now + write_latency;
            r.resp = aw_queue[0].resp;
            r.serial = bursts_taken++;
            b_queue.push_back(r);
            void'(aw_queue.pop_front());
            w_beat = 0;
            writes++;
          end
        end
      end
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        open_writes--;
      end
      if ((!bvalid || bready) && b_queue.size() > 0 && b_queue[0].due <= now) begin
        resp_t r;
        r = b_queue.pop_front();
        release_burst(r.serial);
        bvalid <= 1'b1;
        bid <= r.id;
        bresp <= r.resp;
      end
      // AXI lets write data come before its address. This memory takes no W beat until the
      // address is in, which the protocol allows as well.
      awready <= chance(ready_percent);
      wready  <= chance(ready_percent) && aw_queue.size() > 0;
    end
  end

  // Called between edges: a write response becomes valid on the coming edge
  function automatic bit b_rises();
    return !rst && (!bvalid || bready) && b_queue.size() > 0 && b_queue[0].due <= now + 1;
  endfunction

  // READ CHANNELS

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int                beats;
    longint            due;
  } read_t;

  read_t   ar_queue[$];
  int      r_beat;

  always @(posedge clk) begin
    if (rst) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      ar_queue.delete();
      r_beat = 0;
    end else begin
      if (arvalid && arready) begin
        read_t r;
        check_burst(araddr, arlen, arsize, arburst, "read");
        r.id = arid;
        r.addr = araddr;
        r.beats = arlen + 1;
        r.due = now + read_latency;
        ar_queue.push_back(r);
      end
      if (rvalid && rready) begin
        r_beat++;
        if (r_beat == ar_queue[0].beats) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
          reads++;
        end
      end
      if ((!rvalid || rready) && ar_queue.size() > 0 && ar_queue[0].due <= now && chance(rvalid_percent)) begin
        logic [DATA_W-1:0] d;
        for (int i = 0; i < BYTES; i++) d[8*i+:8] = peek(ar_queue[0].addr + r_beat * BYTES + i);
        rvalid <= 1'b1;
        rid    <= ar_queue[0].id;
        rdata  <= d;
        rresp  <= in_range(ar_queue[0].addr + r_beat * BYTES, BYTES, read_error_lo, read_error_hi) ? read_error_resp : 2'b00;
        if (in_range(ar_queue[0].addr + r_beat * BYTES, BYTES, read_error_lo, read_error_hi)) read_errors_given++;
        rlast  <= (r_beat + 1 == ar_queue[0].beats);
      end else if (rvalid && rready) begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end
      arready <= chance(ready_percent);
    end
  end

endmodule
