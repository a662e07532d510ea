// Per-session round-trip estimates and retransmission timeout of the session engine.
module mst_tcp_rtt #(
    parameter integer SESSIONS = 64,
    parameter integer SAMPLE_W = 28
) (
    input wire clk,
    input wire rst,

    // CONFIGURATION
    input wire [31:0] cfg_rto_init,  // timer ticks
    input wire [31:0] cfg_rto_min,
    input wire [31:0] cfg_rto_max,

    // SAMPLES FROM THE WRITE-BACK STAGE
    input wire                c_valid,
    input wire [         5:0] c_session,
    input wire                c_rtt_first,   // no sample taken yet in this connection
    input wire                sample_valid,
    input wire [SAMPLE_W-1:0] sample,

    // RTO OF THE COMPARE STAGE
    input  wire [ 5:0] p_session,
    output wire [31:0] rto_stored,

    // STATUS READ PORT
    input  wire [ 5:0] stb_status_session,
    input  wire        status_rtt_first,
    output reg  [31:0] eng_st_srtt,         // SRTT x 8, timer ticks
    output reg  [31:0] eng_st_rto
);

  localparam integer SESSION_W = 6;
  localparam integer SRTT_W = 31;
  localparam integer RTTVAR_W = 31;

  reg  [         31:0] rto_mem            [0:SESSIONS-1];
  reg  [   SRTT_W-1:0] srtt_mem           [0:SESSIONS-1];
  reg  [ RTTVAR_W-1:0] rttvar_mem         [0:SESSIONS-1];
  reg  [ SESSIONS-1:0] rto_ready_reg;

  // ESTIMATOR
  reg                  sample_valid_reg;
  reg  [SESSION_W-1:0] sample_session_reg;
  reg                  sample_first_reg;
  reg  [ SAMPLE_W-1:0] sample_value_reg;
  wire                 est_srtt_valid;
  wire [SESSION_W-1:0] est_srtt_session;
  wire [   SRTT_W-1:0] est_srtt;
  wire [ RTTVAR_W-1:0] est_rttvar;
  wire                 est_rto_valid;
  wire [SESSION_W-1:0] est_rto_session;
  wire [         31:0] est_rto;

  always @(posedge clk) begin
    if (rst) begin
      sample_valid_reg <= 1'b0;
    end else begin
      sample_valid_reg <= c_valid && sample_valid;
    end
    sample_session_reg <= c_session;
    sample_first_reg   <= c_rtt_first;
    sample_value_reg   <= sample;
  end

  mst_rtt_est #(
      .TICK_W  (32),
      .SAMPLE_W(SAMPLE_W),
      .SRTT_W  (SRTT_W),
      .RTTVAR_W(RTTVAR_W),
      .TAG_W   (SESSION_W)
  ) u_rtt_est (
      .clk           (clk),
      .rst           (rst),
      .in_valid      (sample_valid_reg),
      .in_tag        (sample_session_reg),
      .in_first      (sample_first_reg),
      .in_sample     (sample_value_reg),
      .in_srtt       (srtt_mem[sample_session_reg]),
      .in_rttvar     (rttvar_mem[sample_session_reg]),
      .cfg_rto_min   (cfg_rto_min),
      .cfg_rto_max   (cfg_rto_max),
      .out_srtt_valid(est_srtt_valid),
      .out_srtt_tag  (est_srtt_session),
      .out_srtt      (est_srtt),
      .out_rttvar    (est_rttvar),
      .out_rto_valid (est_rto_valid),
      .out_rto_tag   (est_rto_session),
      .out_rto       (est_rto)
  );

  // Estimator arrays hold no control state. A session reads them only after
  // its first sample wrote them.
  always @(posedge clk) begin
    if (est_srtt_valid) begin
      srtt_mem[est_srtt_session]   <= est_srtt;
      rttvar_mem[est_srtt_session] <= est_rttvar;
    end
    if (est_rto_valid) begin
      rto_mem[est_rto_session] <= est_rto;
    end
  end

  // The first estimate reaches rto_mem five cycles after its sample, and two more events of the
  // session can arm a timer in that time. They take the initial RTO, not the previous
  // connection's value.
  always @(posedge clk) begin
    if (rst) begin
      rto_ready_reg <= {SESSIONS{1'b0}};
    end else begin
      if (est_rto_valid) begin
        rto_ready_reg[est_rto_session] <= 1'b1;
      end
      if (c_valid && sample_valid && c_rtt_first) begin
        rto_ready_reg[c_session] <= 1'b0;
      end
    end
  end

  assign rto_stored = rto_ready_reg[p_session] ? rto_mem[p_session] : cfg_rto_init;

  // STATUS PORT
  // The SRTT and RTO words are read in the same cycle as the status RAM, and
  // read as zero and the initial RTO until the first sample.
  reg [SESSION_W-1:0] status_session_reg;

  always @(posedge clk) begin
    status_session_reg <= stb_status_session;
  end

  always @(*) begin
    eng_st_srtt = {{(32 - SRTT_W) {1'b0}}, srtt_mem[status_session_reg]};
    eng_st_rto  = rto_mem[status_session_reg];
    if (status_rtt_first || !rto_ready_reg[status_session_reg]) begin
      eng_st_srtt = 32'd0;
      eng_st_rto  = cfg_rto_init;
    end
  end

endmodule
