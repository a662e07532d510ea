// Bound assertions of the SipHash unit.
module mst_iss_hash_chk #(
    parameter int MSG_BYTES = 12
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [          127:0] s_key,
    input logic [MSG_BYTES*8-1:0] s_message,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [           63:0] m_hash,
    input logic                   busy_reg
);

  localparam int LATENCY = 4 * (MSG_BYTES / 8 + 1) + 9;

  // REQUEST SIDE
  a_request_held :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_valid && !s_ready |=>
                   s_valid && $stable(s_key) && $stable(s_message))
  else $error("hash request dropped or changed before it was taken");

  a_one_at_a_time :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (busy_reg || m_valid) |-> !s_ready)
  else $error("hash request taken while one is in flight");

  a_nothing_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready)
  else $error("hash request taken in reset");

  // RESULT SIDE
  a_result_latency :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_valid && s_ready |->
                   ##LATENCY $rose(m_valid))
  else $error("hash result not after the fixed latency");

  a_result_owed :
  assert property (@(posedge clk) disable iff ($sampled(rst)) $rose(m_valid) |->
                   $past(s_valid && s_ready, LATENCY))
  else $error("hash result without a request");

  a_result_held :
  assert property (@(posedge clk) disable iff ($sampled(rst)) m_valid && !m_ready |=>
                   m_valid && $stable(m_hash))
  else $error("hash result dropped or changed before it was taken");

  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !m_valid && !busy_reg)
  else $error("hash unit active right after reset");

endmodule

bind mst_iss_hash mst_iss_hash_chk #(.MSG_BYTES(MSG_BYTES)) u_chk (.*);
