// Link-side AXI rules held by the isolation stage across DMA resets.
module mst_axi_iso_chk (
    input logic clk,
    input logic rst_bus,
    input logic rst,
    input logic [63:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic [63:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic s_axi_rvalid,
    input logic s_axi_bvalid,
    input logic s_axi_awready,
    input logic s_axi_arready,
    input logic quiet
);

  // VALID HELD UNTIL READY
  aw_hold :
  assert property (@(posedge clk) disable iff (rst_bus)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen));
  ar_hold :
  assert property (@(posedge clk) disable iff (rst_bus)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen));
  w_hold :
  assert property (@(posedge clk) disable iff (rst_bus)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wlast));

  // NOTHING REACHES A DMA IN RESET OR BEFORE THE OLD WORK IS DONE
  no_response_in_reset :
  assert property (@(posedge clk) disable iff (rst_bus) (rst || !quiet) |-> !s_axi_rvalid && !s_axi_bvalid);
  no_request_in_reset :
  assert property (@(posedge clk) disable iff (rst_bus) (rst || !quiet) |-> !s_axi_awready && !s_axi_arready);

  // OLD WORK ENDS
  drains :
  assert property (@(posedge clk) disable iff (rst_bus || rst) !quiet |-> ##[1:4096] quiet);

endmodule

bind mst_axi_iso mst_axi_iso_chk u_chk (.*);
