// DMA engine: ring registers, transmit ring reader, receive and event ring writer.
module mst_dma #(
    parameter integer SESSIONS = 64
) (
    input wire clk,
    input wire rst,
    input wire rst_bus,

    // REGISTER BUS
    input  wire        reg_req,
    input  wire        reg_we,
    input  wire [19:0] reg_addr,
    input  wire [31:0] reg_wdata,
    input  wire [ 3:0] reg_wstrb,
    input  wire        reg_sel_dma,
    output wire        dma_reg_ack,
    output wire [31:0] dma_reg_rdata,
    output wire        dma_reg_err,

    // AXI4 MASTER TOWARD THE ISOLATION STAGE
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire         bus_quiet,

    // HOST SEGMENTS TO THE RETRANSMIT BUFFER
    output wire         dma_seg_valid,
    input  wire         dma_seg_ready,
    output wire [  5:0] dma_seg_session,
    output wire [ 10:0] dma_seg_len,
    output wire [  7:0] dma_seg_flags,
    output wire         dma_dat_valid,
    input  wire         dma_dat_ready,
    output wire [127:0] dma_dat_data,
    output wire         dma_dat_last,
    output wire         dma_dat_error,
    output wire [  5:0] dma_mss_session,
    input  wire [ 15:0] dma_mss_value,

    // RECEIVED PAYLOAD FROM THE RX FIFO
    input  wire         rxf_c2h_valid,
    output wire         rxf_c2h_ready,
    input  wire [127:0] rxf_c2h_data,
    input  wire [ 15:0] rxf_c2h_keep,
    input  wire         rxf_c2h_last,
    input  wire [  5:0] rxf_c2h_session,
    input  wire [ 10:0] rxf_c2h_len,
    input  wire [ 31:0] rxf_c2h_seq,
    output wire         dma_rxf_release,

    // FINISHED TRANSMIT DESCRIPTORS
    output wire       dma_desc_finish,
    output wire [5:0] dma_desc_session,

    // EVENT SOURCES
    input  wire        eng_evt_valid,
    input  wire [ 5:0] eng_evt_session,
    input  wire [ 3:0] eng_evt_state,
    input  wire        ins_rec_valid,
    output wire        ins_rec_ready,
    input  wire [15:0] ins_rec_order_id,
    input  wire [ 5:0] ins_rec_session,
    input  wire [ 2:0] ins_rec_template,
    input  wire [ 3:0] ins_rec_status,
    input  wire [63:0] ins_rec_arm_ts,
    input  wire [63:0] ins_rec_first_ts,
    input  wire [63:0] ins_rec_last_ts,

    // INTERRUPT CAUSES
    output wire irq_rx,
    output wire irq_evt,
    output wire irq_error
);

  // The DMA also restarts with the host link, so no transfer of a lost link is waited for.
  wire dma_rst = rst | rst_bus;

  // REGISTER OFFSETS
  localparam [11:0] R_CONTROL = 12'h000;
  localparam [11:0] R_STATUS = 12'h004;
  localparam [11:0] R_EVT_DROPS = 12'h008;
  localparam [11:0] R_H2C_BASE_LO = 12'h010;
  localparam [11:0] R_H2C_BASE_HI = 12'h014;
  localparam [11:0] R_H2C_SIZE = 12'h018;
  localparam [11:0] R_H2C_PROD = 12'h01c;
  localparam [11:0] R_H2C_CONS = 12'h020;
  localparam [11:0] R_RX_BASE_LO = 12'h030;
  localparam [11:0] R_RX_BASE_HI = 12'h034;
  localparam [11:0] R_RX_SIZE = 12'h038;
  localparam [11:0] R_RX_PROD = 12'h03c;
  localparam [11:0] R_RX_CONS = 12'h040;
  localparam [11:0] R_EVT_BASE_LO = 12'h050;
  localparam [11:0] R_EVT_BASE_HI = 12'h054;
  localparam [11:0] R_EVT_SIZE = 12'h058;
  localparam [11:0] R_EVT_PROD = 12'h05c;
  localparam [11:0] R_EVT_CONS = 12'h060;

  localparam [7:0] EVT_STATE = 8'd1;
  localparam [7:0] EVT_H2C_DONE = 8'd2;
  localparam [7:0] EVT_ORDER = 8'd3;

  localparam integer H2C_ENTRY_LOG2 = 4;  // 16-byte descriptors
  localparam integer RX_ENTRY_LOG2 = 11;  // 2 KiB entries
  localparam integer EVT_ENTRY_LOG2 = 5;  // 32-byte records

  localparam integer RECORD_W = 256;
  localparam integer SOURCE_DEPTH = 4;
  localparam integer ORDER_DEPTH = 8;  // one full event burst of order records
  localparam [4:0] SIZE_LOG2_MAX = 5'd15;

  // SETTINGS
  reg [2:0] control_reg;  // bit 0 transmit ring, bit 1 receive ring, bit 2 event ring
  reg [63:0] h2c_base_reg;
  reg [4:0] h2c_size_reg;
  reg [15:0] h2c_prod_reg;
  reg [63:0] rx_base_reg;
  reg [4:0] rx_size_reg;
  reg [15:0] rx_cons_reg;
  reg [63:0] evt_base_reg;
  reg [4:0] evt_size_reg;
  reg [15:0] evt_cons_reg;
  reg evt_drop_flag_reg;
  reg h2c_error_flag_reg;
  reg write_error_flag_reg;
  reg [31:0] evt_drops_reg;
  reg [1:0] drops_now_reg;  // records dropped on the previous edge, by the writer and at a source

  reg ack_reg;
  reg err_reg;
  reg [31:0] rdata_reg;

  wire [15:0] h2c_cons;
  wire [15:0] rx_prod;
  wire [15:0] evt_prod;
  wire evt_drop_stb;
  wire source_drop_stb;

  wire h2c_done_valid;
  wire h2c_done_ready;
  wire [5:0] h2c_done_session;
  wire [7:0] h2c_done_status;
  wire [15:0] h2c_done_index;

  // REGISTER ACCESS
  // The register file decodes the region, so only the offset bits are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] address = reg_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] offset = address[11:0];
  wire access = reg_req & reg_sel_dma;
  wire write = access & reg_we;
  wire [31:0] wmask = {{8{reg_wstrb[3]}}, {8{reg_wstrb[2]}}, {8{reg_wstrb[1]}}, {8{reg_wstrb[0]}}};

  // Ring geometry may change only while that ring is disabled.
  wire h2c_locked = control_reg[0];
  wire rx_locked = control_reg[1];
  wire evt_locked = control_reg[2];

  reg offset_known;
  reg offset_locked;
  reg [31:0] read_value;
  always @(*) begin
    offset_known  = 1'b1;
    offset_locked = 1'b0;
    read_value    = 32'd0;
    case (offset)
      R_CONTROL: read_value = {29'd0, control_reg};
      R_STATUS:
      read_value = {28'd0, write_error_flag_reg, bus_quiet, h2c_error_flag_reg, evt_drop_flag_reg};
      R_EVT_DROPS: read_value = evt_drops_reg;
      R_H2C_BASE_LO: begin
        read_value    = h2c_base_reg[31:0];
        offset_locked = h2c_locked;
      end
      R_H2C_BASE_HI: begin
        read_value    = h2c_base_reg[63:32];
        offset_locked = h2c_locked;
      end
      R_H2C_SIZE: begin
        read_value    = {27'd0, h2c_size_reg};
        offset_locked = h2c_locked;
      end
      R_H2C_PROD: read_value = {16'd0, h2c_prod_reg};
      R_H2C_CONS: read_value = {16'd0, h2c_cons};
      R_RX_BASE_LO: begin
        read_value    = rx_base_reg[31:0];
        offset_locked = rx_locked;
      end
      R_RX_BASE_HI: begin
        read_value    = rx_base_reg[63:32];
        offset_locked = rx_locked;
      end
      R_RX_SIZE: begin
        read_value    = {27'd0, rx_size_reg};
        offset_locked = rx_locked;
      end
      R_RX_PROD: read_value = {16'd0, rx_prod};
      R_RX_CONS: read_value = {16'd0, rx_cons_reg};
      R_EVT_BASE_LO: begin
        read_value    = evt_base_reg[31:0];
        offset_locked = evt_locked;
      end
      R_EVT_BASE_HI: begin
        read_value    = evt_base_reg[63:32];
        offset_locked = evt_locked;
      end
      R_EVT_SIZE: begin
        read_value    = {27'd0, evt_size_reg};
        offset_locked = evt_locked;
      end
      R_EVT_PROD: read_value = {16'd0, evt_prod};
      R_EVT_CONS: read_value = {16'd0, evt_cons_reg};
      default: offset_known = 1'b0;
    endcase
  end

  // SLVERR and DECERR both have bit 1 set.
  wire bus_error_response = m_axi_bresp[1];

  wire [31:0] merged = (read_value & ~wmask) | (reg_wdata & wmask);

  // BASE ALIGNMENT
  // Entries and records are moved as whole aligned beats, and the receive and event writers add
  // the slot above the entry bits, so a write that leaves a base bit below the entry size set
  // is refused.
  reg base_misaligned;
  always @(*) begin
    case (offset)
      R_H2C_BASE_LO: base_misaligned = merged[H2C_ENTRY_LOG2-1:0] != {H2C_ENTRY_LOG2{1'b0}};
      R_RX_BASE_LO: base_misaligned = merged[RX_ENTRY_LOG2-1:0] != {RX_ENTRY_LOG2{1'b0}};
      R_EVT_BASE_LO: base_misaligned = merged[EVT_ENTRY_LOG2-1:0] != {EVT_ENTRY_LOG2{1'b0}};
      default: base_misaligned = 1'b0;
    endcase
  end

  wire write_refused = offset_locked | base_misaligned;
  wire write_ok = write & offset_known & ~write_refused;

  function [4:0] clamp_size;
    input [31:0] value;
    begin
      clamp_size = (value[31:5] != 27'd0 || value[4:0] > SIZE_LOG2_MAX) ? SIZE_LOG2_MAX :
                   (value[4:0] == 5'd0) ? 5'd1 : value[4:0];
    end
  endfunction

  always @(posedge clk) begin
    if (dma_rst) begin
      control_reg          <= 3'd0;
      h2c_base_reg         <= 64'd0;
      h2c_size_reg         <= 5'd1;
      h2c_prod_reg         <= 16'd0;
      rx_base_reg          <= 64'd0;
      rx_size_reg          <= 5'd1;
      rx_cons_reg          <= 16'd0;
      evt_base_reg         <= 64'd0;
      evt_size_reg         <= 5'd1;
      evt_cons_reg         <= 16'd0;
      evt_drop_flag_reg    <= 1'b0;
      h2c_error_flag_reg   <= 1'b0;
      write_error_flag_reg <= 1'b0;
      evt_drops_reg        <= 32'd0;
      drops_now_reg        <= 2'd0;
    end else begin
      // The writer and the state source can drop a record on the same edge, so both are
      // counted. They are counted one edge later, which keeps the writer's choice logic off
      // the counter's carry chain. Hardware sets win over a clearing write on the same edge.
      drops_now_reg <= {1'b0, evt_drop_stb} + {1'b0, source_drop_stb};
      if (drops_now_reg != 2'd0) begin
        evt_drop_flag_reg <= 1'b1;
        evt_drops_reg     <= evt_drops_reg + {30'd0, drops_now_reg};
      end else if (write_ok && offset == R_STATUS && reg_wstrb[0] && reg_wdata[0]) begin
        evt_drop_flag_reg <= 1'b0;
      end

      if (h2c_done_valid && h2c_done_ready && h2c_done_status != 8'd0) begin
        h2c_error_flag_reg <= 1'b1;
      end else if (write_ok && offset == R_STATUS && reg_wstrb[0] && reg_wdata[1]) begin
        h2c_error_flag_reg <= 1'b0;
      end

      if (m_axi_bvalid && m_axi_bready && bus_error_response) begin
        write_error_flag_reg <= 1'b1;
      end else if (write_ok && offset == R_STATUS && reg_wstrb[0] && reg_wdata[3]) begin
        write_error_flag_reg <= 1'b0;
      end

      if (write_ok) begin
        case (offset)
          R_CONTROL: control_reg <= merged[2:0];
          R_H2C_BASE_LO: h2c_base_reg[31:0] <= merged;
          R_H2C_BASE_HI: h2c_base_reg[63:32] <= merged;
          R_H2C_SIZE: h2c_size_reg <= clamp_size(reg_wdata);
          R_H2C_PROD: h2c_prod_reg <= merged[15:0];
          R_RX_BASE_LO: rx_base_reg[31:0] <= merged;
          R_RX_BASE_HI: rx_base_reg[63:32] <= merged;
          R_RX_SIZE: rx_size_reg <= clamp_size(reg_wdata);
          R_RX_CONS: rx_cons_reg <= merged[15:0];
          R_EVT_BASE_LO: evt_base_reg[31:0] <= merged;
          R_EVT_BASE_HI: evt_base_reg[63:32] <= merged;
          R_EVT_SIZE: evt_size_reg <= clamp_size(reg_wdata);
          R_EVT_CONS: evt_cons_reg <= merged[15:0];
          default: ;
        endcase
      end
    end
  end

  // ANSWER
  // The register port is answered on the edge after every access, also while rst_bus holds the
  // rings in reset, because the register file waits for the answer and only rst ends that wait.
  // An access sampled while rst_bus is high, or answered while it is high, gets SLVERR and reads
  // 0. The reset returns the registers to their reset values either way.
  always @(posedge clk) begin
    if (rst) begin
      ack_reg   <= 1'b0;
      err_reg   <= 1'b0;
      rdata_reg <= 32'd0;
    end else begin
      ack_reg   <= access;
      err_reg   <= access & (rst_bus | ~offset_known | (reg_we & write_refused));
      rdata_reg <= (access & ~reg_we & ~rst_bus) ? read_value : 32'd0;
    end
  end

  assign dma_reg_ack   = ack_reg;
  assign dma_reg_err   = err_reg | (ack_reg & rst_bus);
  assign dma_reg_rdata = rst_bus ? 32'd0 : rdata_reg;

  // TRANSMIT RING
  mst_dma_h2c #(
      .SESSIONS(SESSIONS)
  ) u_h2c (
      .clk           (clk),
      .rst           (dma_rst),
      .enable        (control_reg[0] & bus_quiet),
      .ring_base     (h2c_base_reg),
      .ring_size_log2(h2c_size_reg),
      .ring_prod     (h2c_prod_reg),
      .ring_cons     (h2c_cons),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .mss_session   (dma_mss_session),
      .mss_value     (dma_mss_value),
      .m_seg_valid   (dma_seg_valid),
      .m_seg_ready   (dma_seg_ready),
      .m_seg_session (dma_seg_session),
      .m_seg_len     (dma_seg_len),
      .m_seg_flags   (dma_seg_flags),
      .m_dat_valid   (dma_dat_valid),
      .m_dat_ready   (dma_dat_ready),
      .m_dat_data    (dma_dat_data),
      .m_dat_last    (dma_dat_last),
      .m_dat_error   (dma_dat_error),
      .done_valid    (h2c_done_valid),
      .done_ready    (h2c_done_ready),
      .done_session  (h2c_done_session),
      .done_status   (h2c_done_status),
      .done_index    (h2c_done_index),
      .finish_valid  (dma_desc_finish),
      .finish_session(dma_desc_session)
  );

  // EVENT SOURCES
  // Each source has a small queue, and a record that finds its queue full is dropped and
  // counted. Completions are never dropped: the ring reader waits instead.
  wire [RECORD_W-1:0] state_record = {
    192'd0, 16'd0, 16'd0, 8'd0, 4'd0, eng_evt_state, 2'd0, eng_evt_session, EVT_STATE
  };
  wire [RECORD_W-1:0] done_record = {
    192'd0, 16'd0, h2c_done_index, 8'd0, h2c_done_status, 2'd0, h2c_done_session, EVT_H2C_DONE
  };
  wire [RECORD_W-1:0] order_record = {
    ins_rec_last_ts,
    ins_rec_first_ts,
    ins_rec_arm_ts,
    16'd0,
    ins_rec_order_id,
    5'd0,
    ins_rec_template,
    4'd0,
    ins_rec_status,
    2'd0,
    ins_rec_session,
    EVT_ORDER
  };

  wire state_in_ready;
  wire order_in_ready;
  wire [2:0] source_valid;
  wire [2:0] source_ready;
  wire [RECORD_W-1:0] state_out;
  wire [RECORD_W-1:0] done_out;
  wire [RECORD_W-1:0] order_out;
  wire [2:0] state_count;
  wire [2:0] done_count;
  wire [3:0] order_count;

  // An order record that waits for room is held by its handshake, so it is no drop.
  assign source_drop_stb = eng_evt_valid & ~state_in_ready;

  // Order records wait for room in their queue. In reset they are taken and dropped, as every
  // record made while the DMA is in reset is, so the instrumentation never waits on a reset DMA.
  assign ins_rec_ready   = order_in_ready | dma_rst;

  // Free counts are not needed, because the writer sizes its bursts from the fill levels.
  /* verilator lint_off PINCONNECTEMPTY */
  mst_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(SOURCE_DEPTH)
  ) u_state_queue (
      .clk    (clk),
      .rst    (dma_rst),
      .s_valid(eng_evt_valid),
      .s_ready(state_in_ready),
      .s_data (state_record),
      .m_valid(source_valid[0]),
      .m_ready(source_ready[0]),
      .m_data (state_out),
      .count  (state_count),
      .free   ()
  );

  mst_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(SOURCE_DEPTH)
  ) u_done_queue (
      .clk    (clk),
      .rst    (dma_rst),
      .s_valid(h2c_done_valid),
      .s_ready(h2c_done_ready),
      .s_data (done_record),
      .m_valid(source_valid[1]),
      .m_ready(source_ready[1]),
      .m_data (done_out),
      .count  (done_count),
      .free   ()
  );

  mst_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_queue (
      .clk    (clk),
      .rst    (dma_rst),
      .s_valid(ins_rec_valid),
      .s_ready(order_in_ready),
      .s_data (order_record),
      .m_valid(source_valid[2]),
      .m_ready(source_ready[2]),
      .m_data (order_out),
      .count  (order_count),
      .free   ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // SOURCE ROTATION
  reg [1:0] turn_reg;
  reg [1:0] pick;
  always @(*) begin
    case (turn_reg)
      2'd0: pick = source_valid[0] ? 2'd0 : source_valid[1] ? 2'd1 : 2'd2;
      2'd1: pick = source_valid[1] ? 2'd1 : source_valid[2] ? 2'd2 : 2'd0;
      default: pick = source_valid[2] ? 2'd2 : source_valid[0] ? 2'd0 : 2'd1;
    endcase
  end

  wire evt_valid = |source_valid;
  wire [4:0] evt_count = {2'd0, state_count} + {2'd0, done_count} + {1'b0, order_count};
  wire evt_ready;
  wire [RECORD_W-1:0] evt_data = (pick == 2'd0) ? state_out : (pick == 2'd1) ? done_out : order_out;

  assign source_ready = {3{evt_ready}} & (3'b001 << pick);

  always @(posedge clk) begin
    if (dma_rst) begin
      turn_reg <= 2'd0;
    end else if (evt_valid && evt_ready) begin
      turn_reg <= (pick == 2'd2) ? 2'd0 : pick + 2'd1;
    end
  end

  // RECEIVE AND EVENT RINGS
  mst_dma_c2h u_c2h (
      .clk          (clk),
      .rst          (rst),
      .rst_bus      (rst_bus),
      .rx_enable    (control_reg[1] & bus_quiet),
      .rx_base      (rx_base_reg),
      .rx_size_log2 (rx_size_reg),
      .rx_cons      (rx_cons_reg),
      .rx_prod      (rx_prod),
      .evt_enable   (control_reg[2] & bus_quiet),
      .evt_base     (evt_base_reg),
      .evt_size_log2(evt_size_reg),
      .evt_cons     (evt_cons_reg),
      .evt_prod     (evt_prod),
      .evt_drop_stb (evt_drop_stb),
      .s_rx_valid   (rxf_c2h_valid),
      .s_rx_ready   (rxf_c2h_ready),
      .s_rx_data    (rxf_c2h_data),
      .s_rx_keep    (rxf_c2h_keep),
      .s_rx_last    (rxf_c2h_last),
      .s_rx_session (rxf_c2h_session),
      .s_rx_len     (rxf_c2h_len),
      .s_rx_seq     (rxf_c2h_seq),
      .rx_release   (dma_rxf_release),
      .s_evt_valid  (evt_valid),
      .s_evt_ready  (evt_ready),
      .s_evt_data   (evt_data),
      .s_evt_count  (evt_count),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  assign m_axi_awid = 4'd0;
  assign m_axi_arid = 4'd1;

  // INTERRUPTS
  assign irq_rx = rx_prod != rx_cons_reg;
  assign irq_evt = evt_prod != evt_cons_reg;
  assign irq_error = evt_drop_flag_reg | h2c_error_flag_reg | write_error_flag_reg;

endmodule
