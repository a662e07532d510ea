// Timer tick, TCP timestamp clock and round-robin deadline scan of the sessions.
module mst_timers #(
    parameter integer SESSIONS = 64
) (
    input wire clk,
    input wire rst,

    // CONFIGURATION
    input wire [15:0] cfg_tick_cycles,  // clock cycles per timer tick
    input wire [15:0] cfg_ts_prescale,  // timer ticks per timestamp tick

    // CLOCKS
    output reg [31:0] tmr_now,  // timer ticks
    output reg        tmr_tick, // tmr_now advanced on this edge
    output reg [31:0] ts_clock, // timestamp ticks
    output reg [31:0] iss_clock,// timer ticks divided by four

    // DEADLINE SCAN READ PORT
    output reg                         tmr_scan_valid,
    output reg  [$clog2(SESSIONS)-1:0] tmr_scan_session,
    input  wire                        eng_scan_rto_on,
    input  wire [                31:0] eng_scan_rto_dl,
    input  wire                        eng_scan_delack_on,
    input  wire [                31:0] eng_scan_delack_dl,
    input  wire                        eng_scan_idle_on,
    input  wire [                31:0] eng_scan_idle_dl,

    // EXPIRIES
    output reg                         tmr_exp_valid,
    input  wire                        tmr_exp_ready,
    output reg  [$clog2(SESSIONS)-1:0] tmr_exp_session,
    output reg  [                 2:0] tmr_exp_kinds
);

  localparam integer SESSION_W = $clog2(SESSIONS);
  localparam integer LAST_INDEX = SESSIONS - 1;
  localparam [SESSION_W-1:0] LAST_SESSION = LAST_INDEX[SESSION_W-1:0];

  // TICK AND TIMESTAMP PRESCALERS
  reg  [15:0] tick_count_reg;
  reg  [15:0] ts_count_reg;
  wire        tick_now = (tick_count_reg + 16'd1 >= cfg_tick_cycles);
  wire        ts_now = (ts_count_reg + 16'd1 >= cfg_ts_prescale);

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= 16'd0;
      ts_count_reg   <= 16'd0;
      tmr_now        <= 32'd0;
      tmr_tick       <= 1'b0;
      ts_clock       <= 32'd0;
      iss_clock      <= 32'd0;
    end else begin
      tick_count_reg <= tick_now ? 16'd0 : tick_count_reg + 16'd1;
      tmr_tick       <= tick_now;
      if (tick_now) begin
        tmr_now      <= tmr_now + 32'd1;
        if (tmr_now[1:0] == 2'd3) begin
          iss_clock <= iss_clock + 32'd1;
        end
        ts_count_reg <= ts_now ? 16'd0 : ts_count_reg + 16'd1;
        if (ts_now) begin
          ts_clock <= ts_clock + 32'd1;
        end
      end
    end
  end

  // DEADLINE COMPARE
  reg compare_valid_reg;
  reg [SESSION_W-1:0] compare_session_reg;
  // Only the sign of each difference is used, for a modulo 2^32 compare.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] rto_late = tmr_now - eng_scan_rto_dl;
  wire [31:0] delack_late = tmr_now - eng_scan_delack_dl;
  wire [31:0] idle_late = ts_clock - eng_scan_idle_dl;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] expired = {
    eng_scan_idle_on && !idle_late[31],
    eng_scan_delack_on && !delack_late[31],
    eng_scan_rto_on && !rto_late[31]
  };

  // SCAN INDEX
  // An expiry that finds the output still waiting rewinds the scan to its own
  // session and drops the read in flight, so no expiry is lost.
  wire exp_free = !tmr_exp_valid || tmr_exp_ready;
  wire rewind = compare_valid_reg && (expired != 3'd0) && !exp_free;

  always @(posedge clk) begin
    if (rst) begin
      tmr_scan_valid    <= 1'b0;
      tmr_scan_session  <= {SESSION_W{1'b0}};
      compare_valid_reg <= 1'b0;
    end else begin
      tmr_scan_valid    <= 1'b1;
      compare_valid_reg <= tmr_scan_valid && !rewind;
      if (rewind) begin
        tmr_scan_session <= compare_session_reg;
      end else if (tmr_scan_valid) begin
        tmr_scan_session <= (tmr_scan_session == LAST_SESSION) ? {SESSION_W{1'b0}} :
            tmr_scan_session + 1'b1;
      end
    end
    compare_session_reg <= tmr_scan_session;
  end

  // EXPIRY OUTPUT
  always @(posedge clk) begin
    if (rst) begin
      tmr_exp_valid   <= 1'b0;
      tmr_exp_session <= {SESSION_W{1'b0}};
      tmr_exp_kinds   <= 3'd0;
    end else if (exp_free) begin
      tmr_exp_valid   <= compare_valid_reg && (expired != 3'd0);
      tmr_exp_session <= compare_session_reg;
      tmr_exp_kinds   <= expired;
    end
  end

endmodule
