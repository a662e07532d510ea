// Per-session event counters and the COUNTER register region.
module mst_instr_counters #(
    parameter integer SESSIONS = 64
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        order_valid,
    input  wire [$clog2(SESSIONS)-1:0] order_session,
    input  wire [                 2:0] order_counter,
    output wire                        order_hold,
    input  wire                        retx_valid,
    input  wire [$clog2(SESSIONS)-1:0] retx_session,
    input  wire [                63:0] cycle,
    input  wire [                31:0] record_drops,
    input  wire [                31:0] context_drops,
    input  wire                        reg_req,
    input  wire                        reg_we,
    /* verilator lint_off UNUSEDSIGNAL */  // the region bits are decoded by the register file
    input  wire [                19:0] reg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the clear bit is writable
    input  wire [                31:0] reg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        reg_sel_counter,
    output wire                        counter_reg_ack,
    output wire [                31:0] counter_reg_rdata,
    output wire                        counter_reg_err
);

  localparam integer SESSION_W = $clog2(SESSIONS);
  localparam integer COUNT_W = 48;
  localparam integer ORDER_FIELDS = 5;

  // REGISTER OFFSETS
  localparam [15:0] OFFSET_CTRL = 16'h1000;
  localparam [15:0] OFFSET_CYCLE_LO = 16'h1008;
  localparam [15:0] OFFSET_CYCLE_HI = 16'h100c;
  localparam [15:0] OFFSET_RECORD_DROPS = 16'h1010;
  localparam [15:0] OFFSET_CONTEXT_DROPS = 16'h1014;
  localparam [15:0] OFFSET_SESSION_END = 16'h1000;  // 64 sessions of 0x40 bytes
  localparam [2:0] COUNTER_RETX = 3'd4;
  localparam [2:0] COUNTER_THROTTLED = 3'd5;
  localparam [2:0] FIELD_THROTTLED = 3'd4;  // the order row holds counters 0 to 3 and 5

  // REQUEST CAPTURE
  reg busy_reg;
  reg fetch_reg;
  reg ack_reg;
  reg err_reg;
  reg [31:0] rdata_reg;
  reg [31:0] snapshot_high_reg;
  reg [2:0] fetch_counter_reg;
  reg clear_reg;
  reg hold_reg;
  wire request = reg_req & reg_sel_counter;
  wire [15:0] offset = reg_addr[15:0];
  wire in_sessions = (offset < OFFSET_SESSION_END);
  wire [2:0] counter_index = offset[5:3];
  wire counter_high = offset[2];
  wire counter_known = (counter_index <= COUNTER_THROTTLED);
  wire aligned = (offset[1:0] == 2'b00);

  // COUNTER RAMS
  wire [ORDER_FIELDS*COUNT_W-1:0] order_row;
  wire [COUNT_W-1:0] retx_row;
  reg pending_reg;
  reg [SESSION_W-1:0] fetch_session_reg;
  wire order_ready;
  wire retx_ready;
  wire                            fetch_start = request & ~reg_we & aligned & in_sessions &
      counter_known & ~counter_high & ~busy_reg;
  wire fetch_retx = (fetch_counter_reg == COUNTER_RETX);
  wire fetch_taken = pending_reg & (fetch_retx ? retx_ready : order_ready);

  mst_instr_count_ram #(
      .FIELDS  (ORDER_FIELDS),
      .COUNT_W (COUNT_W),
      .SESSIONS(SESSIONS)
  ) u_order (
      .clk        (clk),
      .rst        (rst),
      .clear      (clear_reg),
      .inc_valid  (order_valid),
      .inc_session(order_session),
      .inc_field  (order_counter),
      .rd_en      (pending_reg & ~fetch_retx),
      .rd_session (fetch_session_reg),
      .rd_ready   (order_ready),
      .rd_data    (order_row)
  );

  mst_instr_count_ram #(
      .FIELDS  (1),
      .COUNT_W (COUNT_W),
      .SESSIONS(SESSIONS)
  ) u_retx (
      .clk        (clk),
      .rst        (rst),
      .clear      (clear_reg),
      .inc_valid  (retx_valid),
      .inc_session(retx_session),
      .inc_field  (1'b0),
      .rd_en      (pending_reg & fetch_retx),
      .rd_session (fetch_session_reg),
      .rd_ready   (retx_ready),
      .rd_data    (retx_row)
  );

  // EVENT HOLD
  // An order counter read that finds the update read on the port in its first cycle holds the
  // order event queue for that cycle, so the port is free two cycles later at the latest. The
  // retransmit events come one per frame and never keep their port busy for two cycles.
  always @(posedge clk) begin
    if (rst) hold_reg <= 1'b0;
    else hold_reg <= fetch_start & (counter_index != COUNTER_RETX) & order_valid;
  end

  assign order_hold = hold_reg;

  // ACCESS
  // The low word of a counter or of the cycle counter takes a snapshot of the whole value, and
  // the high word returns the snapshot, so a counter read as two words is never torn.
  wire [2:0] fetch_field = (fetch_counter_reg == COUNTER_THROTTLED) ? FIELD_THROTTLED :
      fetch_counter_reg;
  reg [COUNT_W-1:0] fetched;
  integer field;

  always @(*) begin
    fetched = retx_row;
    for (field = 0; field < ORDER_FIELDS; field = field + 1) begin
      if (fetch_counter_reg != COUNTER_RETX && fetch_field == field[2:0]) begin
        fetched = order_row[field*COUNT_W+:COUNT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      pending_reg <= 1'b0;
      fetch_reg <= 1'b0;
      ack_reg <= request;
      err_reg <= request;
      clear_reg <= 1'b0;
    end else begin
      ack_reg   <= 1'b0;
      err_reg   <= 1'b0;
      clear_reg <= 1'b0;
      fetch_reg <= fetch_taken;
      if (fetch_taken) pending_reg <= 1'b0;
      if (fetch_reg) begin
        busy_reg          <= 1'b0;
        ack_reg           <= 1'b1;
        snapshot_high_reg <= {{(64 - COUNT_W) {1'b0}}, fetched[COUNT_W-1:32]};
        rdata_reg         <= fetched[31:0];
      end else if (request) begin
        rdata_reg <= 32'd0;
        if (fetch_start) begin
          busy_reg          <= 1'b1;
          pending_reg       <= 1'b1;
          fetch_counter_reg <= counter_index;
          fetch_session_reg <= offset[SESSION_W+5:6];
        end else begin
          ack_reg <= 1'b1;
          if (!aligned) err_reg <= 1'b1;
          else if (in_sessions) begin
            if (reg_we || !counter_known) err_reg <= 1'b1;
            else rdata_reg <= snapshot_high_reg;
          end else if (offset == OFFSET_CTRL) begin
            if (reg_we) clear_reg <= reg_wdata[0];
          end else if (offset == OFFSET_CYCLE_LO && !reg_we) begin
            snapshot_high_reg <= cycle[63:32];
            rdata_reg    <= cycle[31:0];
          end else if (offset == OFFSET_CYCLE_HI && !reg_we) begin
            rdata_reg <= snapshot_high_reg;
          end else if (offset == OFFSET_RECORD_DROPS && !reg_we) begin
            rdata_reg <= record_drops;
          end else if (offset == OFFSET_CONTEXT_DROPS && !reg_we) begin
            rdata_reg <= context_drops;
          end else begin
            err_reg <= 1'b1;
          end
        end
      end
    end
  end

  assign counter_reg_ack   = ack_reg;
  assign counter_reg_rdata = rdata_reg;
  assign counter_reg_err   = err_reg;

endmodule
