`timescale 1ns / 1ps

module tb_mst_mac_tx_gate;

  localparam real CLOCK_HALF_NS = 1.28;
  localparam integer RESET_CYCLES = 4;
  localparam integer CHECK_CYCLES = 64;

  reg         clk = 1'b0;
  reg         rst = 1'b1;
  reg         s_tx_valid = 1'b0;
  reg  [63:0] s_tx_data = 64'd0;
  reg  [ 7:0] s_tx_keep = 8'd0;
  reg         s_tx_first = 1'b0;
  reg         s_tx_last = 1'b0;
  reg         s_tx_lane4 = 1'b0;
  reg         s_tx_abort = 1'b0;
  wire [63:0] m_mii_tx_data;
  wire [ 7:0] m_mii_tx_ctrl;
  wire        mtx_link_ready;
  wire        mtx_next_lane4;
  wire        mtx_sof_stb;
  wire        mtx_eof_stb;
  wire        mtx_eof_good;

  integer     cycle;
  integer     errors = 0;

  always #(CLOCK_HALF_NS) clk = ~clk;

  // Every register of the netlist starts at x, as the cell models leave them.
  mst_mac_tx dut (
      .clk           (clk),
      .rst           (rst),
      .s_tx_valid    (s_tx_valid),
      .s_tx_data     (s_tx_data),
      .s_tx_keep     (s_tx_keep),
      .s_tx_first    (s_tx_first),
      .s_tx_last     (s_tx_last),
      .s_tx_lane4    (s_tx_lane4),
      .s_tx_abort    (s_tx_abort),
      .m_mii_tx_data (m_mii_tx_data),
      .m_mii_tx_ctrl (m_mii_tx_ctrl),
      .mtx_link_ready(mtx_link_ready),
      .mtx_next_lane4(mtx_next_lane4),
      .mtx_sof_stb   (mtx_sof_stb),
      .mtx_eof_stb   (mtx_eof_stb),
      .mtx_eof_good  (mtx_eof_good)
  );

  // RESET, THEN IDLE
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 1'b0;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if ($isunknown({m_mii_tx_ctrl, mtx_link_ready, mtx_next_lane4, mtx_sof_stb, mtx_eof_stb,
                      mtx_eof_good})) begin
        $error("control output unknown %0d cycles after reset: ctrl %b ready %b lane4 %b sof %b eof %b good %b",
               cycle, m_mii_tx_ctrl, mtx_link_ready, mtx_next_lane4, mtx_sof_stb, mtx_eof_stb,
               mtx_eof_good);
        errors = errors + 1;
      end
      if ($isunknown(m_mii_tx_data)) begin
        $error("idle data unknown %0d cycles after reset: %h", cycle, m_mii_tx_data);
        errors = errors + 1;
      end
    end
    if (errors == 0) begin
      $display("gate-level reset check passed: %0d cycles with every output known", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
