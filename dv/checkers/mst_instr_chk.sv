// Bound assertions of the instrumentation unit.
module mst_instr_chk (
    input logic        clk,
    input logic        rst,
    input logic        reg_req,
    input logic        reg_sel_counter,
    input logic        reg_sel_trace,
    input logic        counter_reg_ack,
    input logic        counter_reg_err,
    input logic        trace_reg_ack,
    input logic        trace_reg_err,
    input logic        reg_we,
    input logic        ins_evt_hold,
    input logic        ins_rec_valid,
    input logic        ins_rec_ready,
    input logic [15:0] ins_rec_order_id,
    input logic [63:0] ins_rec_arm_ts,
    input logic [63:0] ins_rec_first_ts,
    input logic [63:0] ins_rec_last_ts,
    input logic [ 2:0] frame_count_reg,
    input logic        first_valid_reg,
    input logic        eof_valid_reg,
    input logic        eof_pop,
    input logic [ 2:0] record_count_reg,
    input logic [63:0] cycle_count,
    input logic        open_valid_reg,
    input logic [ 2:0] open_ctx,
    input logic [ 7:0] ctx_valid_reg
);

  localparam int REPLY_LIMIT = 5;

  // REGISTER BUS
  // Each region answers every request that selects it exactly once, within a few cycles.
  int counter_open;
  int trace_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      counter_open <= 0;
      trace_open   <= 0;
    end else begin
      counter_open <= counter_open + int'(reg_req && reg_sel_counter) - int'(counter_reg_ack);
      trace_open   <= trace_open + int'(reg_req && reg_sel_trace) - int'(trace_reg_ack);
    end
  end

  counter_ack_owed :
  assert property (@(posedge clk) disable iff ($sampled(rst)) counter_reg_ack |-> counter_open > 0 ||
                   (reg_req && reg_sel_counter))
  else $error("counter region acknowledged with no request open");

  trace_ack_owed :
  assert property (@(posedge clk) disable iff ($sampled(rst)) trace_reg_ack |-> trace_open > 0 ||
                   (reg_req && reg_sel_trace))
  else $error("trace region acknowledged with no request open");

  counter_ack_in_time :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (reg_req && reg_sel_counter) |->
                   ##[1:REPLY_LIMIT] counter_reg_ack)
  else $error("counter request not answered in %0d cycles", REPLY_LIMIT);

  trace_ack_in_time :
  assert property (@(posedge clk) disable iff ($sampled(rst)) (reg_req && reg_sel_trace) |->
                   ##[1:REPLY_LIMIT] trace_reg_ack)
  else $error("trace request not answered in %0d cycles", REPLY_LIMIT);

  one_request_at_a_time :
  assert property (@(posedge clk) disable iff ($sampled(rst)) reg_req |-> counter_open == 0 &&
                   trace_open == 0)
  else $error("register request while another is open");

  counter_err_with_ack :
  assert property (@(posedge clk) disable iff ($sampled(rst)) counter_reg_err |-> counter_reg_ack);

  trace_err_with_ack :
  assert property (@(posedge clk) disable iff ($sampled(rst)) trace_reg_err |-> trace_reg_ack);

  // EVENT HOLD
  // A counter read holds the order event queue for at most one cycle, the one after its request.
  hold_spaced :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ins_evt_hold |=> !ins_evt_hold)
  else $error("order event hold on two cycles in a row");

  hold_for_read :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ins_evt_hold |-> $past(
      reg_req && reg_sel_counter && !reg_we
  ))
  else $error("order event hold without a counter read");

  // FRAME AND RECORD QUEUES
  frames_not_overfilled :
  assert property (@(posedge clk) disable iff ($sampled(rst)) first_valid_reg && !eof_pop |->
                   frame_count_reg < 3'd4)
  else $error("more than four frames between the patch point and the pins");

  terminate_has_frame :
  assert property (@(posedge clk) disable iff ($sampled(rst)) eof_valid_reg |-> eof_pop)
  else $error("terminate word with no frame in flight");

  records_bounded :
  assert property (@(posedge clk) disable iff ($sampled(rst)) record_count_reg <= 3'd4);

  record_held :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ins_rec_valid && !ins_rec_ready |=>
                   ins_rec_valid && $stable(ins_rec_order_id) && $stable(ins_rec_last_ts))
  else $error("order record withdrawn before it was taken");

  // ORDER CONTEXTS
  context_free_at_open :
  assert property (@(posedge clk) disable iff ($sampled(rst)) open_valid_reg |-> !ctx_valid_reg[open_ctx])
  else $error("order opened on a tag with two orders still unrecorded");

  // ORDER RECORDS
  record_known :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ins_rec_valid |-> !$isunknown(
      {ins_rec_order_id, ins_rec_arm_ts, ins_rec_first_ts, ins_rec_last_ts}))
  else $error("order record with unknown bits");

  record_time_order :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ins_rec_valid && ins_rec_first_ts != 0 |->
                   ins_rec_arm_ts <= ins_rec_first_ts && ins_rec_first_ts <= ins_rec_last_ts &&
                   ins_rec_last_ts <= cycle_count)
  else $error("order record timestamps out of order");

  cycle_counts :
  assert property (@(posedge clk) disable iff ($sampled(rst)) $past(!rst) |-> cycle_count == $past(cycle_count) + 1);

endmodule

bind mst_instr mst_instr_chk u_chk (.*);
