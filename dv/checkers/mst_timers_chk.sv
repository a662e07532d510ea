// Bound assertions of the timer scan.
module mst_timers_chk #(
    parameter int SESSIONS = 64
) (
    input logic                        clk,
    input logic                        rst,
    input logic [                31:0] tmr_now,
    input logic [                31:0] ts_clock,
    input logic                        tmr_scan_valid,
    input logic [$clog2(SESSIONS)-1:0] tmr_scan_session,
    input logic [$clog2(SESSIONS)-1:0] compare_session_reg,
    input logic                        rewind,
    input logic                        tmr_exp_valid,
    input logic                        tmr_exp_ready,
    input logic [$clog2(SESSIONS)-1:0] tmr_exp_session,
    input logic [                 2:0] tmr_exp_kinds
);

  a_exp_held :
  assert property (@(posedge clk) disable iff ($sampled(rst)) tmr_exp_valid && !tmr_exp_ready |=>
                   tmr_exp_valid && $stable(
      tmr_exp_session
  ) && $stable(
      tmr_exp_kinds
  ))
  else $error("expiry changed while waiting");

  a_exp_kinds :
  assert property (@(posedge clk) disable iff ($sampled(rst)) tmr_exp_valid |-> tmr_exp_kinds != 3'd0)
  else $error("expiry without a kind");

  // The scan steps by one session, or returns to the session whose expiry waited.
  a_scan_step :
  assert property (@(posedge clk) disable iff ($sampled(rst)) tmr_scan_valid && $past(
      tmr_scan_valid
  ) && !$past(
      rst
  ) |-> $past(
      rewind
  ) ? tmr_scan_session == $past(
      compare_session_reg
  ) : tmr_scan_session == ($past(
      tmr_scan_session
  ) + 1'b1) % SESSIONS)
  else $error("scan skipped a session");

  a_clock_steps :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !$past(
      rst
  ) |-> (tmr_now - $past(
      tmr_now
  )) <= 1 && (ts_clock - $past(
      ts_clock
  )) <= 1)
  else $error("timer clock jumped");

endmodule

bind mst_timers mst_timers_chk #(.SESSIONS(SESSIONS)) u_chk (.*);
