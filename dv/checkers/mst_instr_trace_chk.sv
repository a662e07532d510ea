// Trace buffer pair register assertions for mst_instr_trace.
module mst_instr_trace_chk (
    input wire clk,
    input wire rst,
    input wire capture_pair,
    input wire pair_pending_reg,
    input wire fetch_start
);

  // PAIR REGISTER
  // A pair that waits for a host read must be written before the next pair is complete.
  a_pair_not_overwritten :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      pair_pending_reg && fetch_start |-> !capture_pair);

  a_read_once :
  assert property (@(posedge clk) disable iff ($sampled(rst)) fetch_start |=> !fetch_start);

  c_pair_waits : cover property (@(posedge clk) disable iff ($sampled(rst)) pair_pending_reg && fetch_start);

endmodule

bind mst_instr_trace mst_instr_trace_chk u_trace_chk (.*);
