module mst_axil_master_bfm (
    input  logic        clk,
    input  logic        rst,

    output logic [19:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [19:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  int timeout_edges = 2000;
  int max_timeouts  = 4;     // a bus that stops answering ends the run
  int timeouts;
  int accesses;
  int ready_delay = 0;   // edges before bready and rready rise
  bit busy;              // one access at a time when several processes share the bus
  bit ended_by_reset;    // the last access was given up because rst was sampled high

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    araddr  = '0;
    awprot  = '0;
    arprot  = '0;
    wdata   = '0;
    wstrb   = '0;
  end

  function automatic void count_timeout();
    timeouts++;
    if (timeouts >= max_timeouts) $fatal(1, "axil: register bus stopped answering after %0d timeouts", timeouts);
  endfunction

  task automatic write(input bit [19:0] addr, input bit [31:0] data, output bit [1:0] resp,
                       input bit [3:0] strb = 4'hf);
    while (busy) @(posedge clk);
    busy = 1'b1;
    write_access(addr, data, resp, strb);
    busy = 1'b0;
  endtask

  task automatic read(input bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    while (busy) @(posedge clk);
    busy = 1'b1;
    read_access(addr, data, resp);
    busy = 1'b0;
  endtask

  // The master is reset with the port, so an access that meets rst ends with no response.
  task automatic give_up(output bit [1:0] resp);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    resp = 2'bxx;
    ended_by_reset = 1'b1;
  endtask

  task automatic write_access(input bit [19:0] addr, input bit [31:0] data, output bit [1:0] resp,
                              input bit [3:0] strb);
    bit aw_done, w_done;
    int waited;
    accesses++;
    ended_by_reset = 1'b0;
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    wvalid  <= 1'b1;
    aw_done = 0;
    w_done = 0;
    waited = 0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (rst === 1'b1) begin
        give_up(resp);
        return;
      end
      if (awvalid && awready === 1'b1) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready === 1'b1) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (++waited > timeout_edges) begin
        count_timeout();
        awvalid <= 1'b0;
        wvalid <= 1'b0;
        resp = 2'bxx;
        $error("axil: write to %05h not accepted", addr);
        return;
      end
    end
    repeat (ready_delay) @(posedge clk);
    bready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (rst === 1'b1) begin
        give_up(resp);
        return;
      end
      if (++waited > timeout_edges) begin
        count_timeout();
        bready <= 1'b0;
        resp = 2'bxx;
        $error("axil: no write response from %05h", addr);
        return;
      end
    end while (bvalid !== 1'b1);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic read_access(input bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int waited;
    accesses++;
    ended_by_reset = 1'b0;
    araddr  <= addr;
    arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (rst === 1'b1) begin
        give_up(resp);
        data = 'x;
        return;
      end
      if (++waited > timeout_edges) begin
        count_timeout();
        arvalid <= 1'b0;
        data = 'x;
        resp = 2'bxx;
        $error("axil: read of %05h not accepted", addr);
        return;
      end
    end while (arready !== 1'b1);
    arvalid <= 1'b0;
    repeat (ready_delay) @(posedge clk);
    rready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (rst === 1'b1) begin
        give_up(resp);
        data = 'x;
        return;
      end
      if (++waited > timeout_edges) begin
        count_timeout();
        rready <= 1'b0;
        data = 'x;
        resp = 2'bxx;
        $error("axil: no read data from %05h", addr);
        return;
      end
    end while (rvalid !== 1'b1);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  // CHANNELS ONE AT A TIME
  // A test that places a reset on an exact handshake drives each channel itself. An offered
  // valid falls on the edge that takes it or that samples rst high.
  bit offered_aw, offered_w, offered_ar;

  always @(posedge clk) begin
    if (offered_aw && (rst === 1'b1 || awready === 1'b1)) begin
      awvalid <= 1'b0;
      offered_aw = 1'b0;
    end
    if (offered_w && (rst === 1'b1 || wready === 1'b1)) begin
      wvalid <= 1'b0;
      offered_w = 1'b0;
    end
    if (offered_ar && (rst === 1'b1 || arready === 1'b1)) begin
      arvalid <= 1'b0;
      offered_ar = 1'b0;
    end
    if (rst === 1'b1 && !busy) begin
      bready <= 1'b0;
      rready <= 1'b0;
    end
  end

  // Call these between edges.
  task automatic offer_aw(bit [19:0] addr);
    awaddr = addr;
    awvalid = 1'b1;
    offered_aw = 1'b1;
  endtask

  task automatic offer_w(bit [31:0] data, bit [3:0] strb = 4'hf);
    wdata = data;
    wstrb = strb;
    wvalid = 1'b1;
    offered_w = 1'b1;
  endtask

  task automatic offer_ar(bit [19:0] addr);
    araddr = addr;
    arvalid = 1'b1;
    offered_ar = 1'b1;
  endtask

  task automatic take_responses(bit take);
    bready = take;
    rready = take;
  endtask

  // Write that must succeed
  task automatic write_ok(input bit [19:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp !== 2'b00) $error("axil: write %08h to %05h answered %b", data, addr, resp);
  endtask

  task automatic read_ok(input bit [19:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp !== 2'b00) $error("axil: read of %05h answered %b", addr, resp);
  endtask

endmodule
