module mst_strat_bfm
  import mst_strat_pkg::*;
(
    input  logic        clk,
    input  logic        rst,
    input  longint      edge_count,

    output logic        valid,
    input  logic        ready,
    output logic [ 1:0] op,
    output logic [ 1:0] tag,
    output logic [ 5:0] session,
    output logic [ 2:0] template_id,
    output logic [ 1:0] field,
    output logic [63:0] value,
    output logic        commit,
    output logic        abort,

    input  logic        status_valid,
    input  logic [ 1:0] status_tag,
    input  logic [15:0] status_order_id,
    input  logic [ 5:0] status_session,
    input  logic [ 3:0] status_code
);

  mst_strat_beat pending[$];
  mst_strat_beat accepted[$];
  strat_status_t status[$];
  int            late_beats;      // accepted after the edge they were aimed at
  int            unknown_ready;

  initial begin
    valid = 1'b0;
    op = '0;
    tag = '0;
    session = '0;
    template_id = '0;
    field = '0;
    value = '0;
    commit = 1'b0;
    abort = 1'b0;
  end

  function automatic void post(mst_strat_beat b);
    b.accepted_edge = -1;
    pending.push_back(b);
  endfunction

  // The timeout counts from the edge a beat is aimed at
  task automatic wait_accepted(mst_strat_beat b, input int timeout_edges = 1000);
    if (b.at_edge > edge_count) timeout_edges += int'(b.at_edge - edge_count);
    repeat (timeout_edges) begin
      if (b.accepted_edge >= 0) return;
      @(negedge clk);
    end
    if (b.accepted_edge < 0) $error("strat: beat for tag %0d not accepted", b.tag);
  endtask

  // Beats are driven half a cycle before the edge they aim at, and ready is looked at
  // after a short delay so that a ready that follows valid combinationally is seen.
  always @(negedge clk) begin
    mst_strat_beat b;
    if (rst || pending.size() == 0 || pending[0].at_edge > edge_count + 1) begin
      valid = 1'b0;
      commit = 1'b0;
      abort = 1'b0;
    end else begin
      b = pending[0];
      valid = 1'b1;
      op = b.op;
      tag = b.tag;
      session = b.session;
      template_id = b.template_id;
      field = b.field;
      value = b.value;
      commit = b.commit;
      abort = b.abort;
      #0.2;
      if ($isunknown(ready)) unknown_ready++;
      if (ready === 1'b1) begin
        b.accepted_edge = edge_count + 1;
        if (b.at_edge > 0 && b.accepted_edge != b.at_edge) late_beats++;
        accepted.push_back(b);
        void'(pending.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    if (!rst && status_valid === 1'b1) begin
      strat_status_t s;
      s.tag = status_tag;
      s.order_id = status_order_id;
      s.session = status_session;
      s.code = status_code;
      s.at_edge = edge_count;
      status.push_back(s);
    end
  end

endmodule
