// Round-robin pick of one request after a given last-served index.
module mst_sched_rr_pick #(
    parameter integer N = 64
) (
    input  wire [                        N-1:0] req,
    input  wire [((N > 1) ? $clog2(N) : 1)-1:0] last_index,
    output wire                                 pick_valid,
    output wire [((N > 1) ? $clog2(N) : 1)-1:0] pick_index
);

  localparam integer INDEX_W = (N > 1) ? $clog2(N) : 1;

  reg     [      N-1:0] above_last;
  wire                  upper_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // only the binary indices are used
  wire    [      N-1:0] upper_onehot;
  wire    [INDEX_W-1:0] upper_index;
  wire    [      N-1:0] plain_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [INDEX_W-1:0] plain_index;

  integer               i;

  // REQUESTS AFTER THE POINTER
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      above_last[i] = (i > last_index);
    end
  end

  // TWO PRIORITY PICKS
  mst_prio_enc #(
      .N(N)
  ) u_upper (
      .in    (req & above_last),
      .valid (upper_valid),
      .onehot(upper_onehot),
      .index (upper_index)
  );

  mst_prio_enc #(
      .N(N)
  ) u_plain (
      .in    (req),
      .valid (pick_valid),
      .onehot(plain_onehot),
      .index (plain_index)
  );

  assign pick_index = upper_valid ? upper_index : plain_index;

endmodule
