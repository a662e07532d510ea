// AXI4-Lite handshake and register bus assertions for mst_axil_regs.
module mst_axil_regs_chk (
    input wire        clk,
    input wire        rst,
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
  reg [1:0] writes_open;
  reg [1:0] reads_open;

  always @(posedge clk) begin
    if (rst) begin
      outstanding <= 8'd0;
      writes_open <= 2'd0;
      reads_open  <= 2'd0;
    end else begin
      if (reg_req) begin
        outstanding <= sel;
      end else if (|(ack & outstanding)) begin
        outstanding <= 8'd0;
      end
      writes_open <= writes_open + (s_axil_awvalid && s_axil_awready) - (s_axil_bvalid && s_axil_bready);
      reads_open  <= reads_open + (s_axil_arvalid && s_axil_arready) - (s_axil_rvalid && s_axil_rready);
    end
  end

  // Reset is sampled in disable iff, because the condition is otherwise read
  // after the edge that raises or drops it.

  // RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !s_axil_bvalid && !s_axil_rvalid && !reg_req);

  // RESPONSE CHANNELS
  a_b_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rresp) && $stable(s_axil_rdata));
  a_one_response :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !(s_axil_bvalid && s_axil_rvalid));
  a_b_after_aw :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_axil_bvalid |-> writes_open != 0);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_axil_rvalid |-> reads_open != 0);
  a_one_write_open :
  assert property (@(posedge clk) disable iff ($sampled(rst)) writes_open <= 1);
  a_one_read_open :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reads_open <= 1);

  // REGISTER BUS
  a_one_select :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reg_req |-> $onehot(sel));
  a_select_with_req :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !reg_req |-> sel == 8'd0);
  a_one_request :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reg_req |-> outstanding == 8'd0);
  // The DMA is reset by rst_bus alone as well, and must still answer, or the port would hang.
  a_dma_answers_next_edge :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reg_req && reg_sel_dma |=> dma_reg_ack);

endmodule

bind mst_axil_regs mst_axil_regs_chk u_chk (.*);
