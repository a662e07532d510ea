// Priority encoder that picks the lowest set bit.
module mst_prio_enc #(
    parameter integer N = 64
) (
    input  wire [                        N-1:0] in,
    output wire                                 valid,
    output wire [                        N-1:0] onehot,
    output wire [((N > 1) ? $clog2(N) : 1)-1:0] index
);

  assign valid  = |in;
  assign onehot = in & (~in + {{(N - 1) {1'b0}}, 1'b1});

  mst_onehot_enc #(
      .N(N)
  ) u_enc (
      .onehot(onehot),
      .index (index)
  );

endmodule
