// Token bound and conservation assertions for mst_order_throttle.
module mst_order_throttle_chk #(
    parameter integer SESSIONS = 64,
    parameter integer SW = 6
) (
    input logic clk,
    input logic rst,
    input logic cfg_wr_valid,
    input logic [SW-1:0] cfg_wr_session,
    input logic [1:0] cfg_wr_sel,
    input logic [15:0] cfg_wr_data,
    input logic open_valid,
    input logic [SW-1:0] open_session,
    input logic chk_valid,
    input logic [1:0] chk_tag,
    input logic [SW-1:0] chk_session,
    input logic chk_throttled,
    input logic chk_take,
    input logic [3:0] slot_end,
    input logic [3:0] slot_end_sent,
    input logic [4*SW-1:0] slot_session,
    input logic [SESSIONS-1:0] host_ok,
    input logic host_take,
    input logic [SW-1:0] host_take_session,
    input logic host_return,
    input logic host_spend,
    input logic [SESSIONS-1:0] en_reg,
    input logic [SESSIONS-1:0] host_en_reg,
    input logic [9:0] burst_reg[0:SESSIONS-1],
    input logic [9:0] free_reg[0:SESSIONS-1],
    input logic [SESSIONS-1:0] credit_reg,
    input logic [SESSIONS-1:0] zero_reg,
    input logic [SESSIONS-1:0] one_reg,
    input logic [SESSIONS-1:0] over_reg,
    input logic [3:0] hold_reg,
    input logic host_hold_reg,
    input logic [SW-1:0] host_session_reg,
    input logic take_reg,
    input logic [SW-1:0] take_session_reg,
    input logic [1:0] take_tag_reg,
    input logic scan_reg,
    input logic [SW-1:0] scan_session_reg,
    input logic refill,
    input logic refill_added,
    input logic refill_to_free,
    input logic refill_to_credit
);

  localparam logic [1:0] SEL_EN = 2'd0;
  localparam logic [1:0] SEL_BURST = 2'd1;

  // ENDS DUE
  // An order's token is spent or returned on the edge after its end.
  logic [3:0] end_due;
  logic [3:0] end_due_sent;

  always_ff @(posedge clk) begin
    if (rst) begin
      end_due <= 4'd0;
      end_due_sent <= 4'd0;
    end else begin
      end_due <= slot_end;
      end_due_sent <= slot_end & slot_end_sent;
    end
  end

  // TOKENS AS THE CHECK SEES THEM
  // A take waits one edge in take_reg with its token still in free_reg and its hold bit not
  // yet set, so both are put back in place here.
  logic [3:0] slot_held;
  int free_view[SESSIONS];
  int holds[SESSIONS];
  int level[SESSIONS];
  int returns[SESSIONS];
  int free_from_host[SESSIONS];
  int takes[SESSIONS];
  bit loaded[SESSIONS];
  bit burst_written[SESSIONS];

  always_comb begin
    slot_held = hold_reg | (take_reg ? 4'(4'b0001 << take_tag_reg) : 4'b0000);
    for (int s = 0; s < SESSIONS; s++) begin
      free_view[s] = int'(free_reg[s]) - int'(take_reg && take_session_reg == s);
      holds[s] = int'(host_hold_reg && host_session_reg == s);
      returns[s] = int'(host_hold_reg && host_return && host_session_reg == s);
      for (int i = 0; i < 4; i++) begin
        holds[s] += int'(slot_held[i] && slot_session[i*SW+:SW] == s);
        returns[s] += int'(end_due[i] && !end_due_sent[i] && slot_held[i] &&
                           slot_session[i*SW+:SW] == s);
      end
      level[s] = free_view[s] + int'(credit_reg[s]) + holds[s];
      free_from_host[s] = int'(host_take && host_take_session == s && en_reg[s] &&
                               host_en_reg[s] && !credit_reg[s]);
      takes[s] = int'(chk_valid && chk_take && en_reg[s] && chk_session == s);
      loaded[s] = (open_valid && open_session == s) ||
          (cfg_wr_valid && cfg_wr_sel == SEL_EN && cfg_wr_data[0] && !en_reg[s] &&
           cfg_wr_session == s);
      burst_written[s] = cfg_wr_valid && cfg_wr_sel == SEL_BURST && cfg_wr_session == s;
    end
  end

  // NEIGHBOURS
  // Order control takes only an ARM that was not throttled, on a free tag, ends an order once,
  // and keeps a slot's session while it holds a token, through the edge after its end. The
  // scheduler prepares one host frame at a time.
  a_take_not_throttled :
  assert property (@(posedge clk) disable iff ($sampled(rst)) chk_take |-> chk_valid && !chk_throttled);
  a_take_free_tag :
  assert property (@(posedge clk) disable iff ($sampled(rst)) chk_valid && chk_take |-> !slot_held[chk_tag]);
  a_take_slot_session :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      take_reg |-> slot_session[take_tag_reg*SW+:SW] == take_session_reg);
  a_host_take_ok :
  assert property (@(posedge clk) disable iff ($sampled(rst)) host_take |-> host_ok[host_take_session]);
  a_host_one_frame :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      host_take && host_hold_reg |-> host_return || host_spend);

  generate
    for (genvar i = 0; i < 4; i++) begin : g_slot
      a_slot_session_kept :
      assert property (@(posedge clk) disable iff ($sampled(rst))
          slot_held[i] && !end_due[i] |=> slot_session[i*SW+:SW] == $past(slot_session[i*SW+:SW]));
      a_slot_end_once :
      assert property (@(posedge clk) disable iff ($sampled(rst)) end_due[i] |-> !slot_end[i]);
    end
  endgenerate

  // REFILL
  a_no_refill_at_burst :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      refill_added |-> level[scan_session_reg] < int'(burst_reg[scan_session_reg]));
  a_refill_from_visit :
  assert property (@(posedge clk) disable iff ($sampled(rst)) refill |-> scan_reg && en_reg[scan_session_reg]);

  // EXPECTED MOVES
  // Outside loads, BURST writes and the state over the burst, F moves only by returns, refills,
  // takes and host takes. The expected counts are registered here because the simulator used
  // for coverage takes no $past of an array element.
  bit move_due[SESSIONS];
  bit load_due[SESSIONS];
  int free_expected[SESSIONS];
  int load_burst[SESSIONS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SESSIONS; s++) begin
      move_due[s] <= !rst && !loaded[s] && !burst_written[s] && !over_reg[s];
      load_due[s] <= !rst && loaded[s] && !burst_written[s];
      free_expected[s] <= free_view[s] + returns[s] +
          int'(refill_to_free && scan_session_reg == s) - takes[s] - free_from_host[s];
      load_burst[s] <= int'(burst_reg[s]);
    end
  end

  // BOUNDS AND MOVES PER SESSION
  generate
    for (genvar s = 0; s < SESSIONS; s++) begin : g_session
      a_free_not_negative :
      assert property (@(posedge clk) disable iff ($sampled(rst)) free_view[s] >= 0);
      a_level_in_burst :
      assert property (@(posedge clk) disable iff ($sampled(rst))
          level[s] <= int'(burst_reg[s]) ||
          (holds[s] > int'(burst_reg[s]) && free_view[s] == 0 && !credit_reg[s]));
      a_over_flag :
      assert property (@(posedge clk) disable iff ($sampled(rst)) over_reg[s] == (holds[s] > int'(burst_reg[s])));
      a_count_flags :
      assert property (@(posedge clk) disable iff ($sampled(rst))
          zero_reg[s] == (free_reg[s] == 10'd0) && one_reg[s] == (free_reg[s] == 10'd1));
      a_free_moves :
      assert property (@(posedge clk) disable iff ($sampled(rst)) move_due[s] |-> free_view[s] == free_expected[s]);
      a_load :
      assert property (@(posedge clk) disable iff ($sampled(rst))
          load_due[s] |-> !credit_reg[s] &&
          free_view[s] == ((load_burst[s] > holds[s]) ? load_burst[s] - holds[s] : 0));
    end
  endgenerate

  // GHOST TOKENS
  // The checker keeps its own holds and a count of each session's tokens: refills add one,
  // spends take one, a load sets THR_BURST or the holds, and a lowering write or a return over
  // the burst brings the count down to the larger of the two.
  logic [3:0] g_held;
  logic g_host_held;
  int g_host_session;
  int g_tokens[SESSIONS];
  logic [3:0] g_held_next;
  logic g_host_grab;
  logic g_host_next;
  int g_host_session_next;
  int g_tokens_next[SESSIONS];

  always_comb begin
    int spends;
    int holds_next;
    int cap;
    g_held_next = g_held & ~end_due;
    if (chk_valid && chk_take && en_reg[chk_session]) g_held_next[chk_tag] = 1'b1;
    g_host_grab = host_take && en_reg[host_take_session] && host_en_reg[host_take_session];
    g_host_next = g_host_grab || (g_host_held && !host_return && !host_spend);
    g_host_session_next = g_host_grab ? int'(host_take_session) : g_host_session;
    for (int s = 0; s < SESSIONS; s++) begin
      spends = int'(host_spend && g_host_held && g_host_session == s);
      holds_next = int'(g_host_next && g_host_session_next == s);
      for (int i = 0; i < 4; i++) begin
        spends += int'(end_due_sent[i] && g_held[i] && slot_session[i*SW+:SW] == s);
        holds_next += int'(g_held_next[i] && slot_session[i*SW+:SW] == s);
      end
      g_tokens_next[s] = g_tokens[s] + int'(refill_added && scan_session_reg == s) - spends;
      cap = (int'(burst_reg[s]) > holds_next) ? int'(burst_reg[s]) : holds_next;
      if (g_tokens_next[s] > cap || loaded[s]) g_tokens_next[s] = cap;
      if (burst_written[s]) begin
        cap = (int'(cfg_wr_data[9:0]) > holds_next) ? int'(cfg_wr_data[9:0]) : holds_next;
        if (g_tokens_next[s] > cap) g_tokens_next[s] = cap;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      g_held <= 4'd0;
      g_host_held <= 1'b0;
      g_host_session <= 0;
      for (int s = 0; s < SESSIONS; s++) g_tokens[s] <= 0;
    end else begin
      g_held <= g_held_next;
      g_host_held <= g_host_next;
      g_host_session <= g_host_session_next;
      for (int s = 0; s < SESSIONS; s++) g_tokens[s] <= g_tokens_next[s];
    end
  end

  a_holds_tracked :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      slot_held == g_held && host_hold_reg == g_host_held &&
      (!g_host_held || int'(host_session_reg) == g_host_session));

  generate
    for (genvar s = 0; s < SESSIONS; s++) begin : g_ghost
      a_tokens_conserved :
      assert property (@(posedge clk) disable iff ($sampled(rst)) level[s] == g_tokens[s]);
    end
  endgenerate

  // COVER
  int level_visit;
  int returns_most;
  bit spend_on_visit;
  always_comb begin
    level_visit = level[scan_session_reg];
    returns_most = 0;
    for (int s = 0; s < SESSIONS; s++) if (returns[s] > returns_most) returns_most = returns[s];
    spend_on_visit = 1'b0;
    for (int i = 0; i < 4; i++) begin
      spend_on_visit |= end_due_sent[i] && g_held[i] && slot_session[i*SW+:SW] == scan_session_reg;
    end
  end

  c_level_reaches_burst :
  cover property (@(posedge clk) disable iff ($sampled(rst))
      refill_added && level_visit + 1 == int'(burst_reg[scan_session_reg]));
  c_refill_lost : cover property (@(posedge clk) disable iff ($sampled(rst)) refill && !refill_added);
  c_several_returns : cover property (@(posedge clk) disable iff ($sampled(rst)) returns_most >= 2);
  c_host_from_credit :
  cover property (@(posedge clk) disable iff ($sampled(rst))
      host_take && en_reg[host_take_session] && host_en_reg[host_take_session] &&
      credit_reg[host_take_session]);
  c_refill_to_credit : cover property (@(posedge clk) disable iff ($sampled(rst)) refill_to_credit);
  c_over_burst : cover property (@(posedge clk) disable iff ($sampled(rst)) |over_reg);
  c_refill_lost_on_spend :
  cover property (@(posedge clk) disable iff ($sampled(rst)) refill && !refill_added && spend_on_visit);

endmodule

bind mst_order_throttle mst_order_throttle_chk #(
    .SESSIONS(SESSIONS),
    .SW      ($clog2(SESSIONS))
) u_chk (
    .clk              (clk),
    .rst              (rst),
    .cfg_wr_valid     (cfg_wr_valid),
    .cfg_wr_session   (cfg_wr_session),
    .cfg_wr_sel       (cfg_wr_sel),
    .cfg_wr_data      (cfg_wr_data),
    .open_valid       (open_valid),
    .open_session     (open_session),
    .chk_valid        (chk_valid),
    .chk_tag          (chk_tag),
    .chk_session      (chk_session),
    .chk_throttled    (chk_throttled),
    .chk_take         (chk_take),
    .slot_end         (slot_end),
    .slot_end_sent    (slot_end_sent),
    .slot_session     (slot_session),
    .host_ok          (host_ok),
    .host_take        (host_take),
    .host_take_session(host_take_session),
    .host_return      (host_return),
    .host_spend       (host_spend),
    .en_reg           (en_reg),
    .host_en_reg      (host_en_reg),
    .burst_reg        (burst_reg),
    .free_reg         (free_reg),
    .credit_reg       (credit_reg),
    .zero_reg         (zero_reg),
    .one_reg          (one_reg),
    .over_reg         (over_reg),
    .hold_reg         (hold_reg),
    .host_hold_reg    (host_hold_reg),
    .host_session_reg (host_session_reg),
    .take_reg         (take_reg),
    .take_session_reg (take_session_reg),
    .take_tag_reg     (take_tag_reg),
    .scan_reg         (scan_reg),
    .scan_session_reg (scan_session_reg),
    .refill           (refill),
    .refill_added     (refill_added),
    .refill_to_free   (refill_to_free),
    .refill_to_credit (refill_to_credit)
);
