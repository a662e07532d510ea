// Round-robin arbiter with a registered pointer, one grant per cycle.
module mst_rr_arb #(
    parameter integer N = 4
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [                        N-1:0] req,
    input  wire                                 advance,      // grant taken this cycle
    output wire                                 grant_valid,
    output wire [                        N-1:0] grant,
    output wire [((N > 1) ? $clog2(N) : 1)-1:0] grant_index
);

  localparam integer INDEX_W = (N > 1) ? $clog2(N) : 1;

  reg  [      N-1:0] mask_reg;  // requesters above the last grant
  reg  [      N-1:0] mask_next;
  wire [      N-1:0] masked_req = req & mask_reg;
  wire               masked_valid;
  wire [      N-1:0] masked_grant;
  wire [INDEX_W-1:0] masked_index;
  wire [      N-1:0] plain_grant;
  wire [INDEX_W-1:0] plain_index;

  // TWO PRIORITY PICKS
  mst_prio_enc #(
      .N(N)
  ) u_masked (
      .in    (masked_req),
      .valid (masked_valid),
      .onehot(masked_grant),
      .index (masked_index)
  );

  mst_prio_enc #(
      .N(N)
  ) u_plain (
      .in    (req),
      .valid (grant_valid),
      .onehot(plain_grant),
      .index (plain_index)
  );

  assign grant       = masked_valid ? masked_grant : plain_grant;
  assign grant_index = masked_valid ? masked_index : plain_index;

  // POINTER
  always @(*) begin
    mask_next = mask_reg;
    if (advance && grant_valid) begin
      mask_next = ~(grant | (grant -{{(N - 1) {1'b0}}, 1'b1}));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b0}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
