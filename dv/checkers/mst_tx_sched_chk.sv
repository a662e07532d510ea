// Start, promise and handshake assertions for mst_tx_sched.
module mst_tx_sched_chk (
    input wire         clk,
    input wire         rst,
    input wire         ord_start,
    input wire [ 63:0] ord_busy,
    input wire         sch_order_ok,
    input wire [511:0] eng_ctrl_req,
    input wire [ 63:0] rtb_host_pending,
    input wire [ 63:0] thr_host_ok,
    input wire         sch_thr_take,
    input wire [  5:0] sch_thr_take_session,
    input wire         sch_thr_return,
    input wire         sch_thr_spend,
    input wire         mtx_link_ready,
    input wire         mtx_next_lane4,
    input wire         sch_prep_stb,
    input wire [  1:0] sch_prep_class,
    input wire [  5:0] sch_prep_session,
    input wire [  2:0] sch_prep_ctrl,
    input wire         sch_prep_arp_reply,
    input wire         sch_prep_cancel,
    input wire         sch_start,
    input wire         sch_start_lane4,
    input wire         bld_prep_idle,
    input wire         bld_prep_ready,
    input wire         bld_free,
    input wire         sch_blk_valid,
    input wire         bld_blk_ready,
    input wire         prep_valid_reg,
    input wire [  1:0] prep_class_reg,
    input wire [  5:0] prep_session_reg,
    input wire [  2:0] prep_ctrl_reg,
    input wire         prep_arp_reply_reg,
    input wire         prep_rst_reply_reg,
    input wire         holdoff_load,
    input wire         holdoff_expire,
    input wire [  1:0] holdoff_class_reg,
    input wire [  5:0] holdoff_session_reg,
    input wire [  2:0] holdoff_ctrl_reg,
    input wire [  1:0] flight_count_reg,
    input wire [  1:0] flight_class_reg,
    input wire [  5:0] flight_session_reg,
    input wire [  2:0] flight_ctrl_reg,
    input wire         flight_reply_reg
);

  localparam [1:0] CLASS_CTRL = 2'd1;
  localparam [1:0] CLASS_HOST = 2'd3;
  localparam [2:0] CTRL_FIN = 3'd3;

  // ORDER PROMISE
  a_no_start_after_ok :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_order_ok |=> !sch_start);
  a_ok_needs_free_builder :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_order_ok |-> bld_free && mtx_link_ready);
  a_ok_not_with_start :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_order_ok |-> !ord_start && !sch_start);

  // OWN STARTS
  a_start_pulse :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_start |=> !sch_start);
  a_start_conditions :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_start |-> $past(
      bld_prep_ready && bld_free && mtx_link_ready && !ord_start
  ));
  a_start_lane :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_start |-> sch_start_lane4 == $past(
      mtx_next_lane4
  ));
  a_no_start_with_order :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !(sch_start && ord_start));

  // PREPARATION HANDSHAKE
  a_prep_when_idle :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_prep_stb |-> bld_prep_idle);
  a_prep_pulse :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_prep_stb |=> !sch_prep_stb);
  // A cancel is decided on a ready builder and registered, so the sequence hold can mask ready
  // in the cancel cycle. The builder then still holds the frame, as it never goes from ready to
  // waiting.
  a_cancel_when_ready :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      sch_prep_cancel |-> $past(prep_valid_reg && bld_prep_ready) && !bld_prep_idle);
  a_blocked_when_ready :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_blk_valid |-> bld_blk_ready);

  // FIN ORDERING
  // The index is taken in the current cycle, so the vectors are sampled apart.
  reg [63:0] busy_before;
  reg [63:0] pending_before;

  always @(posedge clk) begin
    busy_before    <= ord_busy;
    pending_before <= rtb_host_pending;
  end

  a_fin_prep_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      sch_prep_stb && sch_prep_class == CLASS_CTRL && sch_prep_ctrl == CTRL_FIN && !sch_prep_arp_reply
      |-> !busy_before[sch_prep_session] && !pending_before[sch_prep_session]);
  a_fin_start_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      sch_start && prep_class_reg == CLASS_CTRL && prep_ctrl_reg == CTRL_FIN && !prep_arp_reply_reg
      |-> !busy_before[prep_session_reg] && !pending_before[prep_session_reg]);

  // FRAMES IN FLIGHT
  // The builder reports every frame but a reset reply, in start order, so the count of frames
  // started and not yet reported never goes below zero or above the two it can hold.
  a_flight_bound :
  assert property (@(posedge clk) disable iff ($sampled(rst)) flight_count_reg <= 2'd2);
  a_event_after_start :
  assert property (@(posedge clk) disable iff ($sampled(rst)) holdoff_load |-> flight_count_reg != 2'd0);

  // HOLDOFF
  // An expiring count never unmasks a frame that is prepared or still on the wire, because that
  // frame is served by its own event.
  wire prep_held = prep_class_reg == holdoff_class_reg && prep_session_reg == holdoff_session_reg &&
      (prep_class_reg != CLASS_CTRL || prep_ctrl_reg == holdoff_ctrl_reg);
  wire flight_held = flight_class_reg == holdoff_class_reg &&
      flight_session_reg == holdoff_session_reg &&
      (flight_class_reg != CLASS_CTRL || flight_ctrl_reg == holdoff_ctrl_reg);

  a_expiry_spares_prepared :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      holdoff_expire && prep_valid_reg && !prep_arp_reply_reg && !prep_rst_reply_reg |-> !prep_held);
  a_expiry_spares_sent :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      holdoff_expire && flight_count_reg != 2'd0 && !flight_reply_reg |-> !flight_held);

  // HOST TOKENS
  // A host frame takes its token at preparation and hands it back or spends it exactly once.
  reg host_held;
  always @(posedge clk) begin
    if (rst) host_held <= 1'b0;
    else if (sch_thr_take) host_held <= 1'b1;
    else if (sch_thr_return || sch_thr_spend) host_held <= 1'b0;
  end

  wire prep_is_host = prep_valid_reg && prep_class_reg == CLASS_HOST;

  a_take_where_ok :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      sch_thr_take |-> thr_host_ok[sch_thr_take_session]);
  a_take_prepares_host :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      sch_thr_take |=> sch_prep_stb && sch_prep_class == CLASS_HOST &&
      sch_prep_session == $past(sch_thr_take_session));
  a_host_prep_took :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      sch_prep_stb && sch_prep_class == CLASS_HOST |-> $past(sch_thr_take));
  a_one_host_hold :
  assert property (@(posedge clk) disable iff ($sampled(rst)) sch_thr_take |-> !host_held);
  a_release_of_hold :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      (sch_thr_return || sch_thr_spend) |-> host_held && !(sch_thr_return && sch_thr_spend));
  a_hold_is_prepared_host :
  assert property (@(posedge clk) disable iff ($sampled(rst)) host_held == prep_is_host);
  a_host_start_spends :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      sch_start |-> $past(sch_thr_spend) == $past(prep_class_reg == CLASS_HOST));

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |=> !sch_start && !sch_prep_stb && !sch_order_ok && !sch_blk_valid);

endmodule

bind mst_tx_sched mst_tx_sched_chk u_chk (.*);
