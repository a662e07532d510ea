// RFC 6298 round-trip estimator arithmetic, three register stages.
module mst_rtt_est #(
    parameter integer TICK_W   = 32,
    parameter integer SAMPLE_W = 28,
    parameter integer SRTT_W   = 31,
    parameter integer RTTVAR_W = 31,
    parameter integer TAG_W    = 6
) (
    input wire clk,
    input wire rst,

    input wire                in_valid,
    input wire [   TAG_W-1:0] in_tag,
    input wire                in_first,   // no sample taken yet
    input wire [SAMPLE_W-1:0] in_sample,
    input wire [  SRTT_W-1:0] in_srtt,    // SRTT x 8
    input wire [RTTVAR_W-1:0] in_rttvar,  // RTTVAR x 4

    input wire [TICK_W-1:0] cfg_rto_min,
    input wire [TICK_W-1:0] cfg_rto_max,

    output reg                out_srtt_valid,  // stage 2: SRTT and RTTVAR
    output reg [   TAG_W-1:0] out_srtt_tag,
    output reg [  SRTT_W-1:0] out_srtt,
    output reg [RTTVAR_W-1:0] out_rttvar,
    output reg                out_rto_valid,   // stage 3: RTO
    output reg [   TAG_W-1:0] out_rto_tag,
    output reg [  TICK_W-1:0] out_rto
);

  localparam integer SRTT_FRAC = 3;
  localparam integer RTTVAR_FRAC = 2;
  localparam [RTTVAR_W-1:0] GRANULE = {{(RTTVAR_W - 1) {1'b0}}, 1'b1};

  // STAGE 1: SMOOTHED RTT AND ERROR
  wire [SRTT_W-1:0] sample_scaled = {
    {(SRTT_W - SAMPLE_W - SRTT_FRAC) {1'b0}}, in_sample, {SRTT_FRAC{1'b0}}
  };
  wire [SRTT_W-1:0] sample_wide = {{(SRTT_W - SAMPLE_W) {1'b0}}, in_sample};
  wire [SRTT_W:0] error_up = {1'b0, sample_scaled} - {1'b0, in_srtt};
  wire [SRTT_W-1:0] error_down = in_srtt - sample_scaled;
  // The three fraction bits of the error are truncated away on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SRTT_W-1:0] error_abs = error_up[SRTT_W] ? error_down : error_up[SRTT_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SRTT_W-1:0] srtt_smooth = in_srtt - (in_srtt >> SRTT_FRAC) + sample_wide;
  wire [RTTVAR_W-1:0] rttvar_first = {{(RTTVAR_W - SAMPLE_W - 1) {1'b0}}, in_sample, 1'b0};

  reg s1_valid_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg s1_first_reg;
  reg [SRTT_W-1:0] s1_srtt_reg;
  reg [RTTVAR_W-1:0] s1_rttvar_reg;
  reg [RTTVAR_W-1:0] s1_error_reg;  // |SRTT - R| in ticks, truncated

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
    s1_tag_reg    <= in_tag;
    s1_first_reg  <= in_first;
    s1_srtt_reg   <= in_first ? sample_scaled : srtt_smooth;
    s1_rttvar_reg <= in_first ? rttvar_first : in_rttvar;
    s1_error_reg  <= {{(RTTVAR_W - SRTT_W + SRTT_FRAC) {1'b0}}, error_abs[SRTT_W-1:SRTT_FRAC]};
  end

  // STAGE 2: RTT VARIANCE
  wire [RTTVAR_W-1:0] rttvar_smooth = s1_rttvar_reg - (s1_rttvar_reg >> RTTVAR_FRAC) + s1_error_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_srtt_valid <= 1'b0;
    end else begin
      out_srtt_valid <= s1_valid_reg;
    end
    out_srtt_tag <= s1_tag_reg;
    out_srtt     <= s1_srtt_reg;
    out_rttvar   <= s1_first_reg ? s1_rttvar_reg : rttvar_smooth;
  end

  // STAGE 3: TIMEOUT AND CLAMP
  wire [RTTVAR_W-1:0] variance_term = (out_rttvar < GRANULE) ? GRANULE : out_rttvar;
  wire [TICK_W+1:0] srtt_term = {
    {(TICK_W + 2 - SRTT_W + SRTT_FRAC) {1'b0}}, out_srtt[SRTT_W-1:SRTT_FRAC]
  };
  wire [TICK_W+1:0] variance_wide = {{(TICK_W + 2 - RTTVAR_W) {1'b0}}, variance_term};
  wire [TICK_W-1:0] rto_sum = srtt_term[TICK_W-1:0] + variance_wide[TICK_W-1:0];

  // Each bound is tested by a sum of three rows of its own, beside the RTO sum and not behind it,
  // so that the clamp adds only a select to the adders. Only the sign bit of each difference is read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TICK_W+1:0] above_max = srtt_term + variance_wide + {2'b11, ~cfg_rto_max};
  wire [TICK_W+1:0] below_min = srtt_term + variance_wide + {2'b11, ~cfg_rto_min} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire over_max = !above_max[TICK_W+1];
  wire under_min = below_min[TICK_W+1];
  wire max_under_min = cfg_rto_max < cfg_rto_min;
  wire [TICK_W-1:0] rto_clamped = over_max ? (max_under_min ? cfg_rto_min : cfg_rto_max) :
                                  under_min ? cfg_rto_min : rto_sum;

  always @(posedge clk) begin
    if (rst) begin
      out_rto_valid <= 1'b0;
    end else begin
      out_rto_valid <= out_srtt_valid;
    end
    out_rto_tag <= out_srtt_tag;
    out_rto     <= rto_clamped;
  end

endmodule
