`timescale 1ns / 1ps

module tb_top;

  import mst_types_pkg::*;
  import mst_model_pkg::*;
  import mst_bfm_pkg::*;
  import mst_strat_pkg::*;
  import mst_tb_pkg::*;
  import mst_throttle_pkg::*;

  `include "mst_defs.vh"
  `include "mst_tb_regs.svh"

`ifndef MST_SPEC_EN
  `define MST_SPEC_EN 1
`endif
`ifndef MST_INSTR_EN
  `define MST_INSTR_EN 1
`endif

  localparam integer SPEC_EN  = `MST_SPEC_EN;
  localparam integer INSTR_EN = `MST_INSTR_EN;

  // CLOCK, EDGE COUNT AND RESETS
  logic   clk = 1'b0;
  longint edge_count = 0;
  logic   rst = 1'b1;
  logic   rst_bus = 1'b1;

  always #1.28 clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  // The engine's reset registers are unknown until the first edge loads them, so the bound
  // checkers start after that edge.
  initial begin
    $assertoff;
    @(negedge clk);
    $asserton;
  end

  // RESETS AS THE ENGINE SEES THEM
  // The engine registers each reset port once, so its reset is high on an edge exactly when the
  // port was sampled high on the edge before. Tests drive the ports, and monitors, models and
  // checks read these wherever they mean the engine's reset. A test that aims at the first edge
  // of a reset, or the first edge after it, counts RESET_LAG more edges from the port.
  localparam int RESET_LAG = 1;
  logic engine_rst = 1'b1;
  logic engine_rst_bus = 1'b1;

  always @(posedge clk) begin
    engine_rst <= rst;
    engine_rst_bus <= rst_bus;
  end

  // DUT PORTS
  wire [ 63:0] mii_tx_data;
  wire [  7:0] mii_tx_ctrl;
  wire [ 63:0] mii_rx_data;
  wire [  7:0] mii_rx_ctrl;

  wire         strat_valid;
  wire         strat_ready;
  wire [  1:0] strat_op;
  wire [  1:0] strat_tag;
  wire [  5:0] strat_session;
  wire [  2:0] strat_template;
  wire [  1:0] strat_field;
  wire [ 63:0] strat_value;
  wire         strat_commit;
  wire         strat_abort;
  wire         status_valid;
  wire [  1:0] status_tag;
  wire [ 15:0] status_order_id;
  wire [  5:0] status_session;
  wire [  3:0] status_code;

  wire [ 19:0] axil_awaddr;
  wire [  2:0] axil_awprot;
  wire         axil_awvalid;
  wire         axil_awready;
  wire [ 31:0] axil_wdata;
  wire [  3:0] axil_wstrb;
  wire         axil_wvalid;
  wire         axil_wready;
  wire [  1:0] axil_bresp;
  wire         axil_bvalid;
  wire         axil_bready;
  wire [ 19:0] axil_araddr;
  wire [  2:0] axil_arprot;
  wire         axil_arvalid;
  wire         axil_arready;
  wire [ 31:0] axil_rdata;
  wire [  1:0] axil_rresp;
  wire         axil_rvalid;
  wire         axil_rready;

  wire [  3:0] axi_awid;
  wire [ 63:0] axi_awaddr;
  wire [  7:0] axi_awlen;
  wire [  2:0] axi_awsize;
  wire [  1:0] axi_awburst;
  wire         axi_awvalid;
  wire         axi_awready;
  wire [127:0] axi_wdata;
  wire [ 15:0] axi_wstrb;
  wire         axi_wlast;
  wire         axi_wvalid;
  wire         axi_wready;
  wire [  3:0] axi_bid;
  wire [  1:0] axi_bresp;
  wire         axi_bvalid;
  wire         axi_bready;
  wire [  3:0] axi_arid;
  wire [ 63:0] axi_araddr;
  wire [  7:0] axi_arlen;
  wire [  2:0] axi_arsize;
  wire [  1:0] axi_arburst;
  wire         axi_arvalid;
  wire         axi_arready;
  wire [  3:0] axi_rid;
  wire [127:0] axi_rdata;
  wire [  1:0] axi_rresp;
  wire         axi_rlast;
  wire         axi_rvalid;
  wire         axi_rready;
  wire         irq;

  // A synthesized netlist has no parameters and is always the default build.
`ifdef MST_GATE
  mst_toe dut (
`else
  mst_toe #(
      .SPEC_EN   (SPEC_EN),
      .INSTR_EN  (INSTR_EN),
      .N_SESSIONS(64)
  ) dut (
`endif
      .clk                    (clk),
      .rst                    (rst),
      .rst_bus                (rst_bus),
      .m_mii_tx_data          (mii_tx_data),
      .m_mii_tx_ctrl          (mii_tx_ctrl),
      .s_mii_rx_data          (mii_rx_data),
      .s_mii_rx_ctrl          (mii_rx_ctrl),
      .s_strat_valid          (strat_valid),
      .s_strat_ready          (strat_ready),
      .s_strat_op             (strat_op),
      .s_strat_tag            (strat_tag),
      .s_strat_session        (strat_session),
      .s_strat_template       (strat_template),
      .s_strat_field          (strat_field),
      .s_strat_value          (strat_value),
      .s_strat_commit         (strat_commit),
      .s_strat_abort          (strat_abort),
      .m_strat_status_valid   (status_valid),
      .m_strat_status_tag     (status_tag),
      .m_strat_status_order_id(status_order_id),
      .m_strat_status_session (status_session),
      .m_strat_status_code    (status_code),
      .s_axil_awaddr          (axil_awaddr),
      .s_axil_awprot          (axil_awprot),
      .s_axil_awvalid         (axil_awvalid),
      .s_axil_awready         (axil_awready),
      .s_axil_wdata           (axil_wdata),
      .s_axil_wstrb           (axil_wstrb),
      .s_axil_wvalid          (axil_wvalid),
      .s_axil_wready          (axil_wready),
      .s_axil_bresp           (axil_bresp),
      .s_axil_bvalid          (axil_bvalid),
      .s_axil_bready          (axil_bready),
      .s_axil_araddr          (axil_araddr),
      .s_axil_arprot          (axil_arprot),
      .s_axil_arvalid         (axil_arvalid),
      .s_axil_arready         (axil_arready),
      .s_axil_rdata           (axil_rdata),
      .s_axil_rresp           (axil_rresp),
      .s_axil_rvalid          (axil_rvalid),
      .s_axil_rready          (axil_rready),
      .m_axi_awid             (axi_awid),
      .m_axi_awaddr           (axi_awaddr),
      .m_axi_awlen            (axi_awlen),
      .m_axi_awsize           (axi_awsize),
      .m_axi_awburst          (axi_awburst),
      .m_axi_awvalid          (axi_awvalid),
      .m_axi_awready          (axi_awready),
      .m_axi_wdata            (axi_wdata),
      .m_axi_wstrb            (axi_wstrb),
      .m_axi_wlast            (axi_wlast),
      .m_axi_wvalid           (axi_wvalid),
      .m_axi_wready           (axi_wready),
      .m_axi_bid              (axi_bid),
      .m_axi_bresp            (axi_bresp),
      .m_axi_bvalid           (axi_bvalid),
      .m_axi_bready           (axi_bready),
      .m_axi_arid             (axi_arid),
      .m_axi_araddr           (axi_araddr),
      .m_axi_arlen            (axi_arlen),
      .m_axi_arsize           (axi_arsize),
      .m_axi_arburst          (axi_arburst),
      .m_axi_arvalid          (axi_arvalid),
      .m_axi_arready          (axi_arready),
      .m_axi_rid              (axi_rid),
      .m_axi_rdata            (axi_rdata),
      .m_axi_rresp            (axi_rresp),
      .m_axi_rlast            (axi_rlast),
      .m_axi_rvalid           (axi_rvalid),
      .m_axi_rready           (axi_rready),
      .irq                    (irq)
  );

  // BUS-FUNCTIONAL MODELS
  mst_pcs_bfm pcs (
      .clk       (clk),
      .rst       (engine_rst),
      .edge_count(edge_count),
      .tx_data   (mii_tx_data),
      .tx_ctrl   (mii_tx_ctrl),
      .rx_data   (mii_rx_data),
      .rx_ctrl   (mii_rx_ctrl)
  );

  mst_strat_bfm strat (
      .clk            (clk),
      .rst            (engine_rst),
      .edge_count     (edge_count),
      .valid          (strat_valid),
      .ready          (strat_ready),
      .op             (strat_op),
      .tag            (strat_tag),
      .session        (strat_session),
      .template_id    (strat_template),
      .field          (strat_field),
      .value          (strat_value),
      .commit         (strat_commit),
      .abort          (strat_abort),
      .status_valid   (status_valid),
      .status_tag     (status_tag),
      .status_order_id(status_order_id),
      .status_session (status_session),
      .status_code    (status_code)
  );

  mst_axil_master_bfm axil (
      .clk    (clk),
      .rst    (engine_rst_bus),
      .awaddr (axil_awaddr),
      .awprot (axil_awprot),
      .awvalid(axil_awvalid),
      .awready(axil_awready),
      .wdata  (axil_wdata),
      .wstrb  (axil_wstrb),
      .wvalid (axil_wvalid),
      .wready (axil_wready),
      .bresp  (axil_bresp),
      .bvalid (axil_bvalid),
      .bready (axil_bready),
      .araddr (axil_araddr),
      .arprot (axil_arprot),
      .arvalid(axil_arvalid),
      .arready(axil_arready),
      .rdata  (axil_rdata),
      .rresp  (axil_rresp),
      .rvalid (axil_rvalid),
      .rready (axil_rready)
  );

  mst_axi_mem_bfm host_mem (
      .clk    (clk),
      .rst    (engine_rst_bus),
      .awid   (axi_awid),
      .awaddr (axi_awaddr),
      .awlen  (axi_awlen),
      .awsize (axi_awsize),
      .awburst(axi_awburst),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .wdata  (axi_wdata),
      .wstrb  (axi_wstrb),
      .wlast  (axi_wlast),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .bid    (axi_bid),
      .bresp  (axi_bresp),
      .bvalid (axi_bvalid),
      .bready (axi_bready),
      .arid   (axi_arid),
      .araddr (axi_araddr),
      .arlen  (axi_arlen),
      .arsize (axi_arsize),
      .arburst(axi_arburst),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .rid    (axi_rid),
      .rdata  (axi_rdata),
      .rresp  (axi_rresp),
      .rlast  (axi_rlast),
      .rvalid (axi_rvalid),
      .rready (axi_rready)
  );

  // ENVIRONMENT
  mst_scoreboard sb;
  mst_peer       peer;
  string         test_name;
  string         out_dir;
  longint        timeout_edges;
  int            test_errors;
  bit            check_streams = 1'b1;
  bit            glue_on = 1'b1;
  bit            trace_strat;     // +TRACE_STRAT prints strategy beats, status beats and frames

  `include "mst_tb_host.svh"
  `include "mst_tb_util.svh"
  `include "mst_tb_throttle.svh"
  `include "tests_session.svh"
  `include "tests_orders.svh"
  `include "tests_tcp.svh"
  `include "tests_reset.svh"
  `include "tests_host.svh"
  `include "tests_campaign.svh"
  `include "tests_instr.svh"
  `include "tests_rx.svh"
  `include "tests_protocol.svh"
  `include "tests_iss.svh"
  `include "tests_receive.svh"
  `include "tests_dma.svh"
  `include "tests_bus_reset.svh"
  `include "tests_release.svh"
  `include "tests_bus_reset2.svh"
  `include "tests_cover.svh"
  `include "tests_throttle.svh"
  `include "tests_throttle_stream.svh"

  // COVER POINTS
  covergroup order_cg with function sample (order_cover_t c);
    code: coverpoint c.code {
      bins sent = {MST_ST_SENT};
      bins aborted = {MST_ST_ABORTED};
      bins late_miss = {MST_ST_LATE_MISS};
      bins range = {MST_ST_RANGE};
      bins session_reset = {MST_ST_SESS_RESET};
    }
    mode: coverpoint c.speculative;
    lane: coverpoint c.lane4 iff (c.started);
    vlan: coverpoint c.vlan;
    timestamps: coverpoint c.ts;
    balance: coverpoint c.balance;
    fix: coverpoint c.fix;
    abort_phase: coverpoint c.abort_phase {
      bins before_start = {0};
      bins start_edge = {1};
      bins header = {2};
      bins payload = {3};
      bins decision_edge = {4};
    }
    mode_code: cross mode, code;
    lane_options: cross lane, vlan, timestamps;
  endgroup

  covergroup field_cg with function sample (field_cover_t f);
    kind: coverpoint f.kind {
      bins big_endian = {MST_FK_BIN_BE};
      bins little_endian = {MST_FK_BIN_LE};
      bins ascii = {MST_FK_ASCII};
    }
    width: coverpoint f.width {
      bins one = {1};
      bins two = {2};
      bins four = {4};
      bins eight = {8};
      bins other = {3, [5:7], [9:32]};
    }
    slip: coverpoint f.slip {
      bins early = {[-999:-1]};
      bins on_deadline = {0};
      bins one_late = {1};
    }
    kind_slip: cross kind, slip;
    lane: coverpoint f.lane4 iff (f.slip > -1000);
    lane_slip: cross lane, slip;
  endgroup

  covergroup status_cg with function sample (bit [3:0] code);
    rejection: coverpoint code {
      bins busy_tag = {MST_ST_REJ_TAG};
      bins session = {MST_ST_REJ_SESSION};
      bins template_invalid = {MST_ST_REJ_TEMPLATE};
      bins no_blocks = {MST_ST_REJ_BLOCKS};
      bins waiting = {MST_ST_REJ_WAITING};
      bins protocol = {MST_ST_PROTOCOL};
      bins throttled = {MST_ST_REJ_THROTTLED};
    }
  endgroup

  order_cg  order_cover = new();
  field_cg  field_cover = new();
  status_cg status_cover = new();

  // WATCHDOG
  always @(posedge clk)
    if (edge_count > timeout_edges) $fatal(1, "watchdog: test %s still running after %0d edges", test_name, edge_count);

  // Monitors, peer and scoreboard meet after every BFM has sampled its side of the edge.
  always @(negedge clk) begin
    mst_wire_frame w;
    bytes_t f;
    #0.5;
    if (glue_on) begin
      // The driver records a beat as accepted before its edge comes. It is passed on only once that
      // edge has passed and every status beat that left on it has been seen, since such a status
      // was queued on an earlier edge and has already freed its tag.
      while (strat.status.size() > 0) begin
        if (trace_strat)
          $display("edge %0d: status tag %0d id %0d session %0d code %0d", strat.status[0].at_edge, strat.status[0].tag,
                   strat.status[0].order_id, strat.status[0].session, strat.status[0].code);
        status_cover.sample(strat.status[0].code);
        sb.on_status(strat.status.pop_front());
      end
      while (strat.accepted.size() > 0 && strat.accepted[0].accepted_edge <= edge_count) begin
        if (trace_strat)
          $display("edge %0d: beat op %0d tag %0d session %0d template %0d field %0d commit %0d abort %0d",
                   strat.accepted[0].accepted_edge, strat.accepted[0].op, strat.accepted[0].tag,
                   strat.accepted[0].session, strat.accepted[0].template_id, strat.accepted[0].field,
                   strat.accepted[0].commit, strat.accepted[0].abort);
        sb.on_beat(strat.accepted.pop_front());
      end
      while (pcs.tx_frames.size() > 0) begin
        w = pcs.tx_frames.pop_front();
        if (trace_strat)
          $display("edge %0d: frame started on edge %0d lane4 %0b, %0d bytes, status %0d", edge_count, w.start_edge, w.lane4,
                   w.data.size(), w.status);
        sb.on_frame(w);
        if (w.status == FRAME_GOOD) peer.deliver(w.without_fcs(), edge_count);
      end
      peer.service_in(edge_count);
      sb.tick(edge_count);
      while (sb.order_samples.size() > 0) order_cover.sample(sb.order_samples.pop_front());
      while (sb.field_samples.size() > 0) field_cover.sample(sb.field_samples.pop_front());
      if (rtt_on) rtt_service();
      while (peer.pop_due(edge_count, f)) begin
        if (rtt_on) rtt_peer_frame(f, edge_count);
        pcs.send_frame(f);
      end
    end
  end

  // TEST SELECTION
  // Every group file ends with a dispatcher run_<group>, and each group's dispatcher waits in a
  // process of its own, so the coverage simulator compiles each group as a separate function of
  // moderate size instead of one for the whole testbench, which it takes very long to build.
  // A build that defines TB_GROUPS holds only the groups named by their own TB_GROUP_<group>
  // defines, as tasks that are never called are not compiled.
`ifndef TB_GROUPS
`define TB_GROUP_session
`define TB_GROUP_orders
`define TB_GROUP_tcp
`define TB_GROUP_reset
`define TB_GROUP_host
`define TB_GROUP_campaign
`define TB_GROUP_instr
`define TB_GROUP_rx
`define TB_GROUP_protocol
`define TB_GROUP_iss
`define TB_GROUP_receive
`define TB_GROUP_dma
`define TB_GROUP_bus_reset
`define TB_GROUP_release
`define TB_GROUP_bus_reset2
`define TB_GROUP_cover
`define TB_GROUP_throttle
`define TB_GROUP_throttle_stream
`endif

  bit dispatch_open;
  bit test_found;
  int groups_built;
  int groups_done;

`ifdef TB_GROUP_session
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_session(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_orders
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_orders(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_tcp
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_tcp(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_reset
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_reset(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_host
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_host(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_campaign
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_campaign(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_instr
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_instr(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_rx
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_rx(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_protocol
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_protocol(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_iss
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_iss(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_receive
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_receive(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_dma
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_dma(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_bus_reset
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_bus_reset(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_release
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_release(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_bus_reset2
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_bus_reset2(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_cover
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_cover(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif

`ifdef TB_GROUP_throttle
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_throttle(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif
`ifdef TB_GROUP_throttle_stream
  initial begin
    bit found;
    groups_built++;
    wait (dispatch_open);
    run_throttle_stream(test_name, found);
    test_found |= found;
    groups_done++;
  end
`endif

  // A coverage build defines TB_SELECTED and no group. Its dispatchers are then generated into the
  // build folder, one process per group, and call only the tests that the build will run.
`ifdef TB_SELECTED
  `include "tb_selected.svh"
`endif

  initial begin
    sb = new();
    peer = new();
    sb.spec_built = SPEC_EN != 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "open_close";
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("TIMEOUT=%d", timeout_edges)) timeout_edges = 400000;
    trace_strat = $test$plusargs("TRACE_STRAT");
    sb.trace_frames = $test$plusargs("TRACE_FRAMES");
    pcs.open_pcaps(out_dir);
    $display("test %s, SPEC_EN %0d, INSTR_EN %0d", test_name, SPEC_EN, INSTR_EN);

    reset_all();
    dispatch_open = 1'b1;
    wait (groups_done == groups_built);
    if (!test_found) $fatal(1, "unknown test %s", test_name);
    finish_test();
  end

endmodule
