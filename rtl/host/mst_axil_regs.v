// AXI4-Lite register front end with the global register region.
module mst_axil_regs #(
    parameter integer SPEC_EN          = 1,
    parameter integer INSTR_EN         = 1,
    parameter integer N_SESSIONS       = 64,
    parameter integer ARP_PRESENT      = 1,
    parameter integer SESSION_PRESENT  = 1,
    parameter integer COMMAND_PRESENT  = 1,
    parameter integer TEMPLATE_PRESENT = 1,
    parameter integer COUNTER_PRESENT  = 1,
    parameter integer TRACE_PRESENT    = 1,
    parameter integer DMA_PRESENT      = 1,
    parameter integer RX_PRESENT       = 1,
    parameter integer IRQ_W            = 16
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             rst_bus,              // resets the handshake with the host interconnect
    // AXI4-Lite slave
    input  wire [     19:0] s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      2:0] s_axil_awprot,        // every access is treated alike
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire             s_axil_awvalid,
    output wire             s_axil_awready,
    input  wire [     31:0] s_axil_wdata,
    input  wire [      3:0] s_axil_wstrb,
    input  wire             s_axil_wvalid,
    output wire             s_axil_wready,
    output wire [      1:0] s_axil_bresp,
    output wire             s_axil_bvalid,
    input  wire             s_axil_bready,
    input  wire [     19:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      2:0] s_axil_arprot,        // every access is treated alike
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire             s_axil_arvalid,
    output wire             s_axil_arready,
    output wire [     31:0] s_axil_rdata,
    output wire [      1:0] s_axil_rresp,
    output wire             s_axil_rvalid,
    input  wire             s_axil_rready,
    // register bus
    output wire             reg_req,
    output wire             reg_we,
    output wire [     19:0] reg_addr,
    output wire [     31:0] reg_wdata,
    output wire [      3:0] reg_wstrb,
    output wire             reg_sel_arp,
    output wire             reg_sel_session,
    output wire             reg_sel_command,
    output wire             reg_sel_template,
    output wire             reg_sel_counter,
    output wire             reg_sel_trace,
    output wire             reg_sel_dma,
    output wire             reg_sel_rx,
    input  wire             arp_reg_ack,
    input  wire [     31:0] arp_reg_rdata,
    input  wire             arp_reg_err,
    input  wire             session_reg_ack,
    input  wire [     31:0] session_reg_rdata,
    input  wire             session_reg_err,
    input  wire             command_reg_ack,
    input  wire [     31:0] command_reg_rdata,
    input  wire             command_reg_err,
    input  wire             template_reg_ack,
    input  wire [     31:0] template_reg_rdata,
    input  wire             template_reg_err,
    input  wire             counter_reg_ack,
    input  wire [     31:0] counter_reg_rdata,
    input  wire             counter_reg_err,
    input  wire             trace_reg_ack,
    input  wire [     31:0] trace_reg_rdata,
    input  wire             trace_reg_err,
    input  wire             dma_reg_ack,
    input  wire [     31:0] dma_reg_rdata,
    input  wire             dma_reg_err,
    input  wire             rx_reg_ack,
    input  wire [     31:0] rx_reg_rdata,
    input  wire             rx_reg_err,
    // configuration
    output wire             cfg_tx_enable,
    output wire             cfg_rx_enable,
    output wire [     47:0] cfg_local_mac,
    output wire [     31:0] cfg_local_ip,
    output wire [    127:0] cfg_iss_key,          // byte i in bits 8i+7:8i
    output wire [     15:0] cfg_tick_cycles,
    output wire [     15:0] cfg_ts_prescale,
    output wire [     31:0] cfg_rto_init,
    output wire [     31:0] cfg_rto_min,
    output wire [     31:0] cfg_rto_max,
    output wire [     31:0] cfg_delack_ticks,
    output wire [     31:0] cfg_keepalive_idle,
    output wire [     31:0] cfg_msl_ticks,
    output wire [      3:0] cfg_syn_retries,
    output wire [      7:0] cfg_starve_limit,
    output wire [     11:0] cfg_order_reserve,
    output wire [     15:0] cfg_thr_tick_cycles,
    output wire [     63:0] cycle_count,
    // interrupts
    input  wire [IRQ_W-1:0] irq_cause,
    output wire             irq
);

  `include "mst_defs.vh"

  // GLOBAL REGISTER OFFSETS
  localparam [11:0] OFS_ID = 12'h000;
  localparam [11:0] OFS_VERSION = 12'h004;
  localparam [11:0] OFS_BUILD = 12'h008;
  localparam [11:0] OFS_CONTROL = 12'h00c;
  localparam [11:0] OFS_LOCAL_MAC_LO = 12'h010;
  localparam [11:0] OFS_LOCAL_MAC_HI = 12'h014;
  localparam [11:0] OFS_LOCAL_IP = 12'h018;
  localparam [11:0] OFS_TICK_CYCLES = 12'h01c;
  localparam [11:0] OFS_TS_PRESCALE = 12'h020;
  localparam [11:0] OFS_RTO_INIT = 12'h024;
  localparam [11:0] OFS_RTO_MIN = 12'h028;
  localparam [11:0] OFS_RTO_MAX = 12'h02c;
  localparam [11:0] OFS_DELACK_TICKS = 12'h030;
  localparam [11:0] OFS_KEEPALIVE_IDLE = 12'h034;
  localparam [11:0] OFS_MSL_TICKS = 12'h038;
  localparam [11:0] OFS_SYN_RETRIES = 12'h03c;
  localparam [11:0] OFS_STARVE_LIMIT = 12'h040;
  localparam [11:0] OFS_ORDER_RESERVE = 12'h044;
  localparam [11:0] OFS_IRQ_STATUS = 12'h048;
  localparam [11:0] OFS_IRQ_MASK = 12'h04c;
  localparam [11:0] OFS_CYCLE_LO = 12'h050;
  localparam [11:0] OFS_CYCLE_HI = 12'h054;
  localparam [11:0] OFS_ISS_KEY0 = 12'h058;
  localparam [11:0] OFS_ISS_KEY1 = 12'h05c;
  localparam [11:0] OFS_ISS_KEY2 = 12'h060;
  localparam [11:0] OFS_ISS_KEY3 = 12'h064;
  localparam [11:0] OFS_THR_TICK_CYCLES = 12'h068;

  // CONSTANTS AND RESET VALUES
  localparam [31:0] ID_VALUE = 32'h4d535430;  // "MST0"
  localparam [31:0] VERSION_VALUE = 32'h00010000;
  localparam integer SESSIONS_MINUS_ONE = N_SESSIONS - 1;
  localparam [31:0] BUILD_VALUE = {
    16'h0000, SESSIONS_MINUS_ONE[7:0], 6'd0, INSTR_EN != 0, SPEC_EN != 0
  };
  localparam [15:0] TICK_CYCLES_RESET = 16'd391;
  localparam [15:0] TS_PRESCALE_RESET = 16'd1000;
  localparam [31:0] RTO_INIT_RESET = 32'd1_000_000;
  localparam [31:0] RTO_MIN_RESET = 32'd1_000_000;
  localparam [31:0] RTO_MAX_RESET = 32'd60_000_000;
  localparam [31:0] DELACK_TICKS_RESET = 32'd40_000;
  localparam [31:0] KEEPALIVE_IDLE_RESET = 32'd7_200_000;
  localparam [31:0] MSL_TICKS_RESET = 32'd30_000;
  localparam [3:0] SYN_RETRIES_RESET = 4'd5;
  localparam [7:0] STARVE_LIMIT_RESET = 8'd16;
  localparam [11:0] ORDER_RESERVE_RESET = 12'd1024;
  localparam [15:0] THR_TICK_CYCLES_RESET = 16'd391;
  localparam [15:0] THR_TICK_CYCLES_MIN = 16'd64;
  localparam [31:0] CYCLE_LO_WRAP = 32'hfffffffe;

  // REGION DECODE
  localparam [19:0] MASK_4K = 20'hff000;
  localparam [19:0] MASK_64K = 20'hf0000;
  localparam [19:0] MASK_128K = 20'he0000;
  localparam integer REGIONS = 8;
  localparam integer R_ARP = 0;
  localparam integer R_SESSION = 1;
  localparam integer R_COMMAND = 2;
  localparam integer R_TEMPLATE = 3;
  localparam integer R_COUNTER = 4;
  localparam integer R_TRACE = 5;
  localparam integer R_DMA = 6;
  localparam integer R_RX = 7;
  localparam [REGIONS-1:0] PRESENT = {
    RX_PRESENT != 0,
    DMA_PRESENT != 0,
    TRACE_PRESENT != 0,
    COUNTER_PRESENT != 0,
    TEMPLATE_PRESENT != 0,
    COMMAND_PRESENT != 0,
    SESSION_PRESENT != 0,
    ARP_PRESENT != 0
  };

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ACCESS = 2'd1;
  localparam [1:0] ST_RESP = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;  // a region still answers an access that rst_bus ended

  // CHANNEL HOLDING REGISTERS
  reg               aw_held_reg;
  reg [       19:0] aw_addr_reg;
  reg               w_held_reg;
  reg [       31:0] w_data_reg;
  reg [        3:0] w_strb_reg;
  reg               ar_held_reg;
  reg [       19:0] ar_addr_reg;
  reg               write_met_reg;  // the held write was met by rst
  reg               read_met_reg;

  // TRANSACTION
  reg [        1:0] state_reg;
  reg               last_write_reg;  // the last transaction was a write
  reg               cur_we_reg;
  reg [       19:0] cur_addr_reg;
  reg               cur_global_reg;
  reg               cur_decerr_reg;
  reg [REGIONS-1:0] cur_region_reg;
  reg               req_reg;
  reg               cur_refused_reg;  // met by rst, answered without a region
  reg               bvalid_reg;
  reg [        1:0] bresp_reg;
  reg               rvalid_reg;
  reg [        1:0] rresp_reg;
  reg [       31:0] rdata_reg;

  // GLOBAL REGISTERS
  reg [        1:0] control_reg;
  reg [       31:0] mac_lo_reg;
  reg [       15:0] mac_hi_reg;
  reg [       31:0] local_ip_reg;
  reg [       15:0] tick_cycles_reg;
  reg [       15:0] ts_prescale_reg;
  reg [       31:0] rto_init_reg;
  reg [       31:0] rto_min_reg;
  reg [       31:0] rto_max_reg;
  reg [       31:0] delack_ticks_reg;
  reg [       31:0] keepalive_idle_reg;
  reg [       31:0] msl_ticks_reg;
  reg [        3:0] syn_retries_reg;
  reg [        7:0] starve_limit_reg;
  reg [       11:0] order_reserve_reg;
  reg [       15:0] thr_tick_cycles_reg;
  reg [  IRQ_W-1:0] irq_status_reg;
  reg [  IRQ_W-1:0] irq_mask_reg;
  reg               irq_reg;
  reg [       31:0] cycle_lo_reg;
  reg [       31:0] cycle_hi_reg;
  reg               cycle_wrap_reg;
  reg [       31:0] cycle_hi_latch_reg;
  reg               mac_staged_reg;  // a low MAC word waits for the high word
  reg [       31:0] mac_lo_staged_reg;
  reg [       31:0] iss_key_reg                                               [0:3];

  // ---------------------------------------------------------------------------
  // AXI CHANNELS
  // ---------------------------------------------------------------------------

  // Readies are gated by both resets themselves, so nothing is taken in reset and the first
  // edge after it can already take an address.
  assign s_axil_awready = !aw_held_reg && !rst && !rst_bus;
  assign s_axil_wready  = !w_held_reg && !rst && !rst_bus;
  assign s_axil_arready = !ar_held_reg && !rst && !rst_bus;

  wire write_waiting = aw_held_reg && w_held_reg;
  wire read_waiting = ar_held_reg;

  // Reads and writes alternate when both wait, so neither can starve the other.
  wire start = state_reg == ST_IDLE && (write_waiting || read_waiting);
  wire start_write = write_waiting && (!read_waiting || !last_write_reg);
  wire [19:0] start_addr = start_write ? aw_addr_reg : ar_addr_reg;
  wire write_done = bvalid_reg && s_axil_bready;
  wire read_done = rvalid_reg && s_axil_rready;

  // The handshake is reset with the host's master by rst_bus. Across rst it is kept, so that
  // every access taken before rst still gets its answer.
  always @(posedge clk) begin
    if (rst_bus) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      ar_held_reg <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr;
      end else if (write_done) begin
        aw_held_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end else if (write_done) begin
        w_held_reg <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_reg <= 1'b1;
        ar_addr_reg <= s_axil_araddr;
      end else if (read_done) begin
        ar_held_reg <= 1'b0;
      end
    end
  end

  // ACCESSES MET BY RST
  // A part taken before an rst edge marks its access until the host takes its response. A write
  // may still wait for its other part after rst falls. A response that was already valid keeps
  // its payload, and the mark leaves with it.
  always @(posedge clk) begin
    if (rst_bus) begin
      write_met_reg <= 1'b0;
      read_met_reg  <= 1'b0;
    end else begin
      if (write_done) begin
        write_met_reg <= 1'b0;
      end else if (rst && (aw_held_reg || w_held_reg)) begin
        write_met_reg <= 1'b1;
      end
      if (read_done) begin
        read_met_reg <= 1'b0;
      end else if (rst && ar_held_reg) begin
        read_met_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------

  reg [REGIONS-1:0] start_region;
  reg               start_global;

  always @(*) begin
    start_global             = (start_addr & MASK_4K) == MST_REG_GLOBAL;
    start_region[R_ARP]      = (start_addr & MASK_4K) == MST_REG_ARP;
    start_region[R_SESSION]  = (start_addr & MASK_64K) == MST_REG_SESSION;
    start_region[R_COMMAND]  = (start_addr & MASK_128K) == MST_REG_COMMAND;
    start_region[R_TEMPLATE] = (start_addr & MASK_128K) == MST_REG_TEMPLATE;
    start_region[R_COUNTER]  = (start_addr & MASK_64K) == MST_REG_COUNTER;
    start_region[R_TRACE]    = (start_addr & MASK_64K) == MST_REG_TRACE;
    start_region[R_DMA]      = (start_addr & MASK_64K) == MST_REG_DMA;
    start_region[R_RX]       = (start_addr & MASK_4K) == MST_REG_RX;
  end

  // An access met by rst reaches no region, as the regions are in reset or have been.
  wire start_refused = rst || (start_write ? write_met_reg : read_met_reg);

  // ---------------------------------------------------------------------------
  // REGION ANSWERS
  // ---------------------------------------------------------------------------

  wire [REGIONS-1:0] region_ack = {
    rx_reg_ack,
    dma_reg_ack,
    trace_reg_ack,
    counter_reg_ack,
    template_reg_ack,
    command_reg_ack,
    session_reg_ack,
    arp_reg_ack
  };
  wire [REGIONS-1:0] region_err = {
    rx_reg_err,
    dma_reg_err,
    trace_reg_err,
    counter_reg_err,
    template_reg_err,
    command_reg_err,
    session_reg_err,
    arp_reg_err
  };
  wire [REGIONS*32-1:0] region_rdata = {
    rx_reg_rdata,
    dma_reg_rdata,
    trace_reg_rdata,
    counter_reg_rdata,
    template_reg_rdata,
    command_reg_rdata,
    session_reg_rdata,
    arp_reg_rdata
  };

  // A region built without its unit answers locally and reads zero.
  wire cur_external = |(cur_region_reg & PRESENT);
  wire ext_ack = |(region_ack & cur_region_reg & PRESENT);
  wire ext_err = |(region_err & cur_region_reg);
  reg [31:0] ext_rdata;
  integer region;

  always @(*) begin
    ext_rdata = 32'd0;
    for (region = 0; region < REGIONS; region = region + 1) begin
      if (cur_region_reg[region]) begin
        ext_rdata = ext_rdata | region_rdata[32*region+:32];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GLOBAL REGION
  // ---------------------------------------------------------------------------

  wire global_access = state_reg == ST_ACCESS && cur_global_reg;
  wire global_write = global_access && cur_we_reg;
  wire [11:0] offset = {cur_addr_reg[11:2], 2'b00};
  wire [31:0] wmask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };
  reg [31:0] global_rdata;
  reg global_known;
  reg global_writable;

  always @(*) begin
    global_known    = 1'b1;
    global_writable = 1'b1;
    global_rdata    = 32'd0;
    case (offset)
      OFS_ID: begin
        global_rdata    = ID_VALUE;
        global_writable = 1'b0;
      end
      OFS_VERSION: begin
        global_rdata    = VERSION_VALUE;
        global_writable = 1'b0;
      end
      OFS_BUILD: begin
        global_rdata    = BUILD_VALUE;
        global_writable = 1'b0;
      end
      OFS_CONTROL: global_rdata[1:0] = control_reg;
      OFS_LOCAL_MAC_LO: global_rdata = mac_lo_reg;
      OFS_LOCAL_MAC_HI: global_rdata[15:0] = mac_hi_reg;
      OFS_LOCAL_IP: global_rdata = local_ip_reg;
      OFS_TICK_CYCLES: global_rdata[15:0] = tick_cycles_reg;
      OFS_TS_PRESCALE: global_rdata[15:0] = ts_prescale_reg;
      OFS_RTO_INIT: global_rdata = rto_init_reg;
      OFS_RTO_MIN: global_rdata = rto_min_reg;
      OFS_RTO_MAX: global_rdata = rto_max_reg;
      OFS_DELACK_TICKS: global_rdata = delack_ticks_reg;
      OFS_KEEPALIVE_IDLE: global_rdata = keepalive_idle_reg;
      OFS_MSL_TICKS: global_rdata = msl_ticks_reg;
      OFS_SYN_RETRIES: global_rdata[3:0] = syn_retries_reg;
      OFS_STARVE_LIMIT: global_rdata[7:0] = starve_limit_reg;
      OFS_ORDER_RESERVE: global_rdata[11:0] = order_reserve_reg;
      OFS_THR_TICK_CYCLES: global_rdata[15:0] = thr_tick_cycles_reg;
      OFS_IRQ_STATUS: global_rdata[IRQ_W-1:0] = irq_status_reg;
      OFS_IRQ_MASK: global_rdata[IRQ_W-1:0] = irq_mask_reg;
      OFS_CYCLE_LO: begin
        global_rdata    = cycle_lo_reg;
        global_writable = 1'b0;
      end
      OFS_CYCLE_HI: begin
        global_rdata    = cycle_hi_latch_reg;
        global_writable = 1'b0;
      end
      OFS_ISS_KEY0, OFS_ISS_KEY1, OFS_ISS_KEY2, OFS_ISS_KEY3: ;
      default: begin
        global_known    = 1'b0;
        global_writable = 1'b0;
      end
    endcase
  end

  // Write-only keys read as zero, so a partial write merges with the key itself, and a
  // partial write of the low MAC word with the word already staged.
  wire key_offset = (offset == OFS_ISS_KEY0) || (offset == OFS_ISS_KEY1) ||
      (offset == OFS_ISS_KEY2) || (offset == OFS_ISS_KEY3);
  wire [1:0] key_index = offset[3:2] - 2'd2;
  wire [31:0] mac_lo_pending = mac_staged_reg ? mac_lo_staged_reg : mac_lo_reg;
  wire [31:0] global_old = key_offset ? iss_key_reg[key_index] :
      (offset == OFS_LOCAL_MAC_LO) ? mac_lo_pending : global_rdata;
  wire [31:0] global_wvalue = (global_old & ~wmask) | (w_data_reg & wmask);

  // A throttle tick below the minimum is refused after the merge, so the register never holds one.
  wire thr_tick_low = offset == OFS_THR_TICK_CYCLES && global_wvalue[15:0] < THR_TICK_CYCLES_MIN;
  wire global_error = !global_known || (cur_we_reg && (!global_writable || thr_tick_low));
  wire global_store = global_write && !global_error;
  wire [IRQ_W-1:0] irq_ones = w_data_reg[IRQ_W-1:0] & wmask[IRQ_W-1:0];
  wire [IRQ_W-1:0] irq_clear = (global_store && offset == OFS_IRQ_STATUS) ? irq_ones : {IRQ_W{1'b0}};
  // a cause on the clearing edge wins
  wire [IRQ_W-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_cause;

  always @(posedge clk) begin
    if (rst) begin
      control_reg         <= 2'b00;
      mac_lo_reg          <= 32'd0;
      mac_hi_reg          <= 16'd0;
      local_ip_reg        <= 32'd0;
      tick_cycles_reg     <= TICK_CYCLES_RESET;
      ts_prescale_reg     <= TS_PRESCALE_RESET;
      rto_init_reg        <= RTO_INIT_RESET;
      rto_min_reg         <= RTO_MIN_RESET;
      rto_max_reg         <= RTO_MAX_RESET;
      delack_ticks_reg    <= DELACK_TICKS_RESET;
      keepalive_idle_reg  <= KEEPALIVE_IDLE_RESET;
      msl_ticks_reg       <= MSL_TICKS_RESET;
      syn_retries_reg     <= SYN_RETRIES_RESET;
      starve_limit_reg    <= STARVE_LIMIT_RESET;
      order_reserve_reg   <= ORDER_RESERVE_RESET;
      thr_tick_cycles_reg <= THR_TICK_CYCLES_RESET;
      irq_status_reg      <= {IRQ_W{1'b0}};
      irq_mask_reg        <= {IRQ_W{1'b0}};
      irq_reg             <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_reg        <= |(irq_status_reg & irq_mask_reg);
      if (global_store) begin
        case (offset)
          OFS_CONTROL:         control_reg <= global_wvalue[1:0];
          OFS_LOCAL_MAC_HI: begin
            mac_hi_reg <= global_wvalue[15:0];
            mac_lo_reg <= mac_lo_pending;
          end
          OFS_LOCAL_IP:        local_ip_reg <= global_wvalue;
          OFS_TICK_CYCLES:     tick_cycles_reg <= global_wvalue[15:0];
          OFS_TS_PRESCALE:     ts_prescale_reg <= global_wvalue[15:0];
          OFS_RTO_INIT:        rto_init_reg <= global_wvalue;
          OFS_RTO_MIN:         rto_min_reg <= global_wvalue;
          OFS_RTO_MAX:         rto_max_reg <= global_wvalue;
          OFS_DELACK_TICKS:    delack_ticks_reg <= global_wvalue;
          OFS_KEEPALIVE_IDLE:  keepalive_idle_reg <= global_wvalue;
          OFS_MSL_TICKS:       msl_ticks_reg <= global_wvalue;
          OFS_SYN_RETRIES:     syn_retries_reg <= global_wvalue[3:0];
          OFS_STARVE_LIMIT:    starve_limit_reg <= global_wvalue[7:0];
          OFS_ORDER_RESERVE:   order_reserve_reg <= global_wvalue[11:0];
          OFS_THR_TICK_CYCLES: thr_tick_cycles_reg <= global_wvalue[15:0];
          OFS_IRQ_MASK:        irq_mask_reg <= global_wvalue[IRQ_W-1:0];
          default:             ;
        endcase
      end
    end
  end

  // LOCAL MAC STAGING AND ISS KEY
  // The low word of LOCAL_MAC waits here and is committed by the write of the high word, so a
  // frame never carries half of a new MAC.
  always @(posedge clk) begin
    if (rst) begin
      mac_staged_reg <= 1'b0;
      iss_key_reg[0] <= 32'd0;
      iss_key_reg[1] <= 32'd0;
      iss_key_reg[2] <= 32'd0;
      iss_key_reg[3] <= 32'd0;
    end else if (global_store) begin
      if (offset == OFS_LOCAL_MAC_LO) begin
        mac_staged_reg <= 1'b1;
      end
      if (offset == OFS_LOCAL_MAC_HI) begin
        mac_staged_reg <= 1'b0;
      end
      if (key_offset) begin
        iss_key_reg[key_index] <= global_wvalue;
      end
    end
  end

  always @(posedge clk) begin
    if (global_store && offset == OFS_LOCAL_MAC_LO) begin
      mac_lo_staged_reg <= global_wvalue;
    end
  end

  // CYCLE COUNTER
  // The upper half steps on a carry registered one cycle ahead, so no 64-bit
  // add sits in one cycle and both halves change on the same edge.
  always @(posedge clk) begin
    if (rst) begin
      cycle_lo_reg       <= 32'd0;
      cycle_hi_reg       <= 32'd0;
      cycle_wrap_reg     <= 1'b0;
      cycle_hi_latch_reg <= 32'd0;
    end else begin
      cycle_lo_reg   <= cycle_lo_reg + 32'd1;
      cycle_hi_reg   <= cycle_hi_reg + {31'd0, cycle_wrap_reg};
      cycle_wrap_reg <= cycle_lo_reg == CYCLE_LO_WRAP;
      if (global_access && !cur_we_reg && offset == OFS_CYCLE_LO) begin
        cycle_hi_latch_reg <= cycle_hi_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRANSACTION ENGINE
  // ---------------------------------------------------------------------------

  // A region that took a request answers it even when rst_bus ends the access, so the port
  // drains that answer before it starts another. rst resets the regions and ends the wait.
  wire answer_owed = (state_reg == ST_ACCESS || state_reg == ST_DRAIN) && cur_external && !ext_ack;

  always @(posedge clk) begin
    if (rst_bus) begin
      state_reg       <= (answer_owed && !rst) ? ST_DRAIN : ST_IDLE;
      last_write_reg  <= 1'b0;
      cur_we_reg      <= 1'b0;
      cur_global_reg  <= 1'b0;
      cur_decerr_reg  <= 1'b0;
      cur_refused_reg <= 1'b0;
      req_reg         <= 1'b0;
      bvalid_reg      <= 1'b0;
      bresp_reg       <= MST_RESP_OKAY;
      rvalid_reg      <= 1'b0;
      rresp_reg       <= MST_RESP_OKAY;
      rdata_reg       <= 32'd0;
      if (!answer_owed || rst) begin
        cur_region_reg <= {REGIONS{1'b0}};
      end
    end else begin
      req_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg       <= ST_ACCESS;
            last_write_reg  <= start_write;
            cur_we_reg      <= start_write;
            cur_addr_reg    <= start_addr;
            cur_refused_reg <= start_refused;
            cur_global_reg  <= start_global && !start_refused;
            cur_decerr_reg  <= !start_global && start_region == {REGIONS{1'b0}};
            cur_region_reg  <= start_refused ? {REGIONS{1'b0}} : start_region;
            req_reg         <= |(start_region & PRESENT) && !start_refused;
          end
        end

        // rst answers an access in service at once, since its region is reset on this edge
        ST_ACCESS: begin
          if (rst || !cur_external || ext_ack) begin
            state_reg  <= ST_RESP;
            bvalid_reg <= cur_we_reg;
            rvalid_reg <= !cur_we_reg;
            rdata_reg  <= 32'd0;
            bresp_reg  <= MST_RESP_OKAY;
            rresp_reg  <= MST_RESP_OKAY;
            if (rst || cur_refused_reg) begin
              bresp_reg <= MST_RESP_SLVERR;
              rresp_reg <= MST_RESP_SLVERR;
            end else if (cur_decerr_reg) begin
              bresp_reg <= MST_RESP_DECERR;
              rresp_reg <= MST_RESP_DECERR;
            end else if (cur_global_reg) begin
              rdata_reg <= global_error ? 32'd0 : global_rdata;
              bresp_reg <= global_error ? MST_RESP_SLVERR : MST_RESP_OKAY;
              rresp_reg <= global_error ? MST_RESP_SLVERR : MST_RESP_OKAY;
            end else if (cur_external) begin
              rdata_reg <= ext_rdata;
              bresp_reg <= ext_err ? MST_RESP_SLVERR : MST_RESP_OKAY;
              rresp_reg <= ext_err ? MST_RESP_SLVERR : MST_RESP_OKAY;
            end
          end
        end

        ST_DRAIN: begin
          if (rst || ext_ack) begin
            state_reg <= ST_IDLE;
          end
        end

        default: begin
          if (write_done || read_done) begin
            state_reg  <= ST_IDLE;
            bvalid_reg <= 1'b0;
            rvalid_reg <= 1'b0;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------

  assign s_axil_bvalid       = bvalid_reg;
  assign s_axil_bresp        = bresp_reg;
  assign s_axil_rvalid       = rvalid_reg;
  assign s_axil_rresp        = rresp_reg;
  assign s_axil_rdata        = rdata_reg;

  assign reg_req             = req_reg;
  assign reg_we              = cur_we_reg;
  assign reg_addr            = cur_addr_reg;
  assign reg_wdata           = w_data_reg;
  assign reg_wstrb           = w_strb_reg;
  assign reg_sel_arp         = req_reg && cur_region_reg[R_ARP];
  assign reg_sel_session     = req_reg && cur_region_reg[R_SESSION];
  assign reg_sel_command     = req_reg && cur_region_reg[R_COMMAND];
  assign reg_sel_template    = req_reg && cur_region_reg[R_TEMPLATE];
  assign reg_sel_counter     = req_reg && cur_region_reg[R_COUNTER];
  assign reg_sel_trace       = req_reg && cur_region_reg[R_TRACE];
  assign reg_sel_dma         = req_reg && cur_region_reg[R_DMA];
  assign reg_sel_rx          = req_reg && cur_region_reg[R_RX];

  assign cfg_tx_enable       = control_reg[0];
  assign cfg_rx_enable       = control_reg[1];
  assign cfg_local_mac       = {mac_hi_reg, mac_lo_reg};
  assign cfg_local_ip        = local_ip_reg;
  assign cfg_iss_key         = {iss_key_reg[3], iss_key_reg[2], iss_key_reg[1], iss_key_reg[0]};
  assign cfg_tick_cycles     = tick_cycles_reg;
  assign cfg_ts_prescale     = ts_prescale_reg;
  assign cfg_rto_init        = rto_init_reg;
  assign cfg_rto_min         = rto_min_reg;
  assign cfg_rto_max         = rto_max_reg;
  assign cfg_delack_ticks    = delack_ticks_reg;
  assign cfg_keepalive_idle  = keepalive_idle_reg;
  assign cfg_msl_ticks       = msl_ticks_reg;
  assign cfg_syn_retries     = syn_retries_reg;
  assign cfg_starve_limit    = starve_limit_reg;
  assign cfg_order_reserve   = order_reserve_reg;
  assign cfg_thr_tick_cycles = thr_tick_cycles_reg;
  assign cycle_count         = {cycle_hi_reg, cycle_lo_reg};
  assign irq                 = irq_reg;

endmodule
