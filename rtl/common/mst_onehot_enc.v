// One-hot to binary encoder, an OR of the indices of the set bits.
module mst_onehot_enc #(
    parameter integer N = 64
) (
    input  wire [                        N-1:0] onehot,
    output reg  [((N > 1) ? $clog2(N) : 1)-1:0] index
);

  localparam integer INDEX_W = (N > 1) ? $clog2(N) : 1;

  integer i;

  always @(*) begin
    index = {INDEX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (onehot[i]) begin
        index = index | i[INDEX_W-1:0];
      end
    end
  end

endmodule
