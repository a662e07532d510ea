// AXI4-Lite handshake and register bus assertions for mst_axil_regs.
module mst_axil_regs_chk (
    input wire        clk,
    input wire        rst,
    input wire        rst_bus,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire        reg_req,
    input wire        reg_sel_arp,
    input wire        reg_sel_session,
    input wire        reg_sel_command,
    input wire        reg_sel_template,
    input wire        reg_sel_counter,
    input wire        reg_sel_trace,
    input wire        reg_sel_dma,
    input wire        reg_sel_rx,
    input wire        arp_reg_ack,
    input wire        session_reg_ack,
    input wire        command_reg_ack,
    input wire        template_reg_ack,
    input wire        counter_reg_ack,
    input wire        trace_reg_ack,
    input wire        dma_reg_ack,
    input wire        rx_reg_ack
);

  localparam [1:0] RESP_SLVERR = 2'b10;

  wire [7:0] sel = {
    reg_sel_rx,
    reg_sel_dma,
    reg_sel_trace,
    reg_sel_counter,
    reg_sel_template,
    reg_sel_command,
    reg_sel_session,
    reg_sel_arp
  };
  wire [7:0] ack = {
    rx_reg_ack,
    dma_reg_ack,
    trace_reg_ack,
    counter_reg_ack,
    template_reg_ack,
    command_reg_ack,
    session_reg_ack,
    arp_reg_ack
  };

  reg [7:0] outstanding;  // region that owes an answer
  reg       aw_open;
  reg       w_open;
  reg       ar_open;
  reg       write_met;  // the open write was met by rst before its response
  reg       read_met;

  wire b_taken = s_axil_bvalid && s_axil_bready;
  wire r_taken = s_axil_rvalid && s_axil_rready;

  // The regions are reset by rst alone, and the port's handshake by rst_bus alone.
  always @(posedge clk) begin
    if (rst) begin
      outstanding <= 8'd0;
    end else if (reg_req) begin
      outstanding <= sel;
    end else if (|(ack & outstanding)) begin
      outstanding <= 8'd0;
    end
  end

  always @(posedge clk) begin
    if (rst_bus) begin
      aw_open   <= 1'b0;
      w_open    <= 1'b0;
      ar_open   <= 1'b0;
      write_met <= 1'b0;
      read_met  <= 1'b0;
    end else begin
      if (b_taken) begin
        aw_open   <= 1'b0;
        w_open    <= 1'b0;
        write_met <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) aw_open <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) w_open <= 1'b1;
        if (rst && (aw_open || w_open) && !s_axil_bvalid) write_met <= 1'b1;
      end
      if (r_taken) begin
        ar_open  <= 1'b0;
        read_met <= 1'b0;
      end else begin
        if (s_axil_arvalid && s_axil_arready) ar_open <= 1'b1;
        if (rst && ar_open && !s_axil_rvalid) read_met <= 1'b1;
      end
    end
  end

  // An access met by rst, with all its parts taken, starts as soon as no response is valid and
  // no access taken after rst is open, and is answered on the next edge.
  wire write_unmet = (aw_open || w_open) && !write_met;
  wire read_unmet = ar_open && !read_met;
  wire met_ready = (aw_open && w_open && write_met) || (ar_open && read_met);
  wire met_waiting = met_ready && !write_unmet && !read_unmet && !s_axil_bvalid && !s_axil_rvalid;

  // Reset is sampled in disable iff, because the condition is otherwise read
  // after the edge that raises or drops it.

  // RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst || rst_bus |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_quiet_after_bus_reset :
  assert property (@(posedge clk) rst_bus |=> !s_axil_bvalid && !s_axil_rvalid && !reg_req);
  a_no_request_after_reset :
  assert property (@(posedge clk) rst |=> !reg_req);

  // RESPONSE CHANNELS
  // A response holds across rst, and only rst_bus ends it.
  a_b_held :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_held :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rresp) && $stable(s_axil_rdata));
  a_one_response :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) !(s_axil_bvalid && s_axil_rvalid));
  a_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) s_axil_bvalid |-> aw_open && w_open);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) s_axil_rvalid |-> ar_open);
  a_one_write_open :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
      (s_axil_awvalid && s_axil_awready |-> !aw_open) and (s_axil_wvalid && s_axil_wready |-> !w_open));
  a_one_read_open :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) s_axil_arvalid && s_axil_arready |-> !ar_open);

  // ACCESSES MET BY RST
  a_met_write_slverr :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
      s_axil_bvalid && write_met |-> s_axil_bresp == RESP_SLVERR);
  a_met_read_slverr :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
      s_axil_rvalid && read_met |-> s_axil_rresp == RESP_SLVERR && s_axil_rdata == 32'd0);
  a_met_answered :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
      met_waiting ##1 met_waiting |=> !met_waiting);

  // REGISTER BUS
  a_one_select :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reg_req |-> $onehot(sel));
  a_select_with_req :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !reg_req |-> sel == 8'd0);
  a_one_request :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reg_req |-> outstanding == 8'd0);
  // rst_bus leaves a request out, so an answer after it must still be owed to that region.
  a_answer_requested :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (ack & ~outstanding) == 8'd0);
  // The DMA is reset by rst_bus alone as well, and still answers, because a request it takes on
  // the first edge of rst_bus is drained by the port after that reset.
  a_dma_answers_next_edge :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reg_req && reg_sel_dma |=> dma_reg_ack);

endmodule

bind mst_axil_regs mst_axil_regs_chk u_chk (.*);
