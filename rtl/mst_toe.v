// Top level of the 64-session TCP order-entry engine.
module mst_toe #(
    parameter integer SPEC_EN    = 1,
    parameter integer INSTR_EN   = 1,
    parameter integer N_SESSIONS = 64
) (
    input wire clk,
    input wire rst,
    input wire rst_bus,

    // 25GMII TRANSMIT
    output wire [63:0] m_mii_tx_data,
    output wire [ 7:0] m_mii_tx_ctrl,

    // 25GMII RECEIVE
    input wire [63:0] s_mii_rx_data,
    input wire [ 7:0] s_mii_rx_ctrl,

    // STRATEGY PORT
    input  wire        s_strat_valid,
    output wire        s_strat_ready,
    input  wire [ 1:0] s_strat_op,
    input  wire [ 1:0] s_strat_tag,
    input  wire [ 5:0] s_strat_session,
    input  wire [ 2:0] s_strat_template,
    input  wire [ 1:0] s_strat_field,
    input  wire [63:0] s_strat_value,
    input  wire        s_strat_commit,
    input  wire        s_strat_abort,

    output wire        m_strat_status_valid,
    output wire [ 1:0] m_strat_status_tag,
    output wire [15:0] m_strat_status_order_id,
    output wire [ 5:0] m_strat_status_session,
    output wire [ 3:0] m_strat_status_code,

    // AXI4-LITE SLAVE
    input  wire [19:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [19:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // AXI4 MASTER
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    output wire irq
);

endmodule
