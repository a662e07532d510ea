// The proof reads this checker as well, and its reader takes no $sampled. A formal reset never
// changes on a clock edge, so the proof reads the reset itself.
`ifdef MST_FORMAL
`define MST_SEQ_ACCT_RESET rst
`else
`define MST_SEQ_ACCT_RESET $sampled(rst)
`endif

module mst_seq_acct_chk #(
    parameter integer SESSIONS  = 64,
    parameter integer SEQ_WIDTH = 32,
    parameter integer SESSION_W = $clog2(SESSIONS)
) (
    input logic clk,
    input logic rst,

    input logic                 eng_una_valid,
    input logic [SESSION_W-1:0] eng_una_session,
    input logic [SEQ_WIDTH-1:0] eng_una,
    input logic [SEQ_WIDTH-1:0] eng_wnd,
    input logic                 eng_snd_init_valid,
    input logic [SEQ_WIDTH-1:0] eng_snd_init,
    input logic                 eng_snd_bump_valid,
    input logic [SESSION_W-1:0] eng_snd_bump_session,
    input logic                 eng_reset_stb,
    input logic [SESSION_W-1:0] eng_reset_session,
    input logic                 bld_txe_valid,
    input logic [SESSION_W-1:0] bld_txe_session,
    input logic [          2:0] bld_txe_kind,
    input logic [         10:0] bld_txe_len,
    input logic                 bld_txe_good,
    input logic [SESSION_W-1:0] ord_uw_session,
    input logic [         16:0] sqa_uw_bytes,
    input logic                 sqa_uw_idle,
    input logic [SESSION_W-1:0] sch_uw_session,
    input logic [         16:0] sqa_uw_bytes_sch,
    input logic                 sqa_uw_idle_sch,
    input logic [SESSION_W-1:0] bld_sqa_session,
    input logic [SEQ_WIDTH-1:0] sqa_snd_nxt,
    input logic [SESSION_W-1:0] eng_sqa_session,
    input logic [SEQ_WIDTH-1:0] sqa_eng_snd_nxt,

    // internal state of the design
    input logic [SEQ_WIDTH-1:0] snd_nxt_reg[SESSIONS],
    input logic [SEQ_WIDTH-1:0] snd_una_reg[SESSIONS],
    input logic [SEQ_WIDTH-1:0] usable_reg [SESSIONS]
);

  localparam logic [2:0] TXE_ORDER = 3'd0;
  localparam logic [2:0] TXE_HOST = 3'd1;
  localparam logic [SEQ_WIDTH-1:0] HALF = SEQ_WIDTH'(1) << (SEQ_WIDTH - 1);

  // Reference state, rebuilt from the ports. Packed so that the proof can read it.
  logic [SESSIONS-1:0][SEQ_WIDTH-1:0] ref_nxt;
  logic [SESSIONS-1:0][SEQ_WIDTH-1:0] ref_una;
  logic [SESSIONS-1:0][SEQ_WIDTH-1:0] ref_wnd;
  logic [SESSIONS-1:0][SEQ_WIDTH-1:0] last_nxt;
  logic [SESSIONS-1:0] saw_advance;
  logic [SESSIONS-1:0] saw_new_data;
  logic [SESSIONS-1:0] saw_abort_only;
  logic [SESSIONS-1:0][SEQ_WIDTH-1:0] expect_nxt;
  logic [SESSIONS-1:0][SEQ_WIDTH-1:0] wnd_peak;  // largest window since the open
  logic [SESSIONS-1:0][1:0] bumps;  // SYN and FIN since the open

  wire new_data = bld_txe_valid && bld_txe_good && (bld_txe_kind == TXE_ORDER || bld_txe_kind == TXE_HOST);

  function automatic logic [SEQ_WIDTH-1:0] exact_usable(input logic [SEQ_WIDTH-1:0] una,
                                                        input logic [SEQ_WIDTH-1:0] nxt,
                                                        input logic [SEQ_WIDTH-1:0] wnd);
    logic [SEQ_WIDTH-1:0] flight;
    flight = nxt - una;
    return (flight >= wnd) ? '0 : wnd - flight;
  endfunction

  function automatic logic [16:0] usable_of(input logic [SEQ_WIDTH-1:0] una,
                                            input logic [SEQ_WIDTH-1:0] nxt,
                                            input logic [SEQ_WIDTH-1:0] wnd);
    logic [SEQ_WIDTH-1:0] flight;
    logic [  SEQ_WIDTH:0] room;
    flight = nxt - una;
    if (flight >= wnd) return 17'd0;
    room = {1'b0, wnd} - {1'b0, flight};
    if (room > 17'h1ffff) return 17'h1ffff;
    return 17'(room);
  endfunction

  // REFERENCE
  always_ff @(posedge clk) begin
    if (rst) begin
      ref_nxt <= '0;
      ref_una <= '0;
      ref_wnd <= '0;
      last_nxt <= '0;
      saw_advance <= '0;
      saw_new_data <= '0;
      saw_abort_only <= '0;
      expect_nxt <= '0;
      wnd_peak <= '0;
      bumps <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        logic                 init_hit;
        logic                 txe_hit;
        logic                 bump_hit;
        logic                 abort_hit;
        logic [SEQ_WIDTH-1:0] nxt;
        init_hit = eng_snd_init_valid && eng_una_session == SESSION_W'(s);
        txe_hit = new_data && bld_txe_session == SESSION_W'(s);
        abort_hit = bld_txe_valid && !bld_txe_good && bld_txe_session == SESSION_W'(s);
        bump_hit = eng_snd_bump_valid && eng_snd_bump_session == SESSION_W'(s);
        nxt = ref_nxt[s];
        if (txe_hit) nxt = nxt + SEQ_WIDTH'(bld_txe_len);
        if (bump_hit) nxt = nxt + 1'b1;
        last_nxt[s] <= snd_nxt_reg[s];
        saw_advance[s] <= init_hit || txe_hit || bump_hit;
        saw_new_data[s] <= txe_hit && !init_hit && !bump_hit;
        saw_abort_only[s] <= abort_hit && !init_hit && !bump_hit;
        expect_nxt[s] <= snd_nxt_reg[s] + SEQ_WIDTH'(bld_txe_len);
        if (bump_hit && bumps[s] != 2'd3) bumps[s] <= bumps[s] + 2'd1;
        if (init_hit) begin
          bumps[s] <= 2'd1;
          wnd_peak[s] <= eng_una_valid ? eng_wnd : '0;
          ref_nxt[s] <= eng_snd_init;
          ref_una[s] <= eng_una_valid ? eng_una : eng_snd_init;
          ref_wnd[s] <= eng_una_valid ? eng_wnd : '0;
        end else begin
          ref_nxt[s] <= nxt;
          if (eng_reset_stb && eng_reset_session == SESSION_W'(s)) begin
            ref_una[s] <= nxt;
            ref_wnd[s] <= '0;
          end else if (eng_una_valid && eng_una_session == SESSION_W'(s)
              && eng_una - ref_una[s] <= ref_nxt[s] - ref_una[s]) begin
            ref_una[s] <= eng_una;
            ref_wnd[s] <= eng_wnd;
            if (eng_wnd > wnd_peak[s]) wnd_peak[s] <= eng_wnd;
          end
        end
      end
    end
  end

  // READ PORTS
  snd_nxt_read :
  assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) sqa_snd_nxt == ref_nxt[bld_sqa_session]);
  snd_nxt_read_engine :
  assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) sqa_eng_snd_nxt == ref_nxt[eng_sqa_session]);
  idle_read_order :
  assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET)
    sqa_uw_idle == (ref_nxt[ord_uw_session] == ref_una[ord_uw_session]));
  idle_read_sched :
  assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET)
    sqa_uw_idle_sch == (ref_nxt[sch_uw_session] == ref_una[sch_uw_session]));
  usable_read_order :
  assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) sqa_uw_bytes == usable_of(
      ref_una[ord_uw_session], ref_nxt[ord_uw_session], ref_wnd[ord_uw_session]
  ));
  usable_read_sched :
  assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) sqa_uw_bytes_sch == usable_of(
      ref_una[sch_uw_session], ref_nxt[sch_uw_session], ref_wnd[sch_uw_session]
  ));

  // PER-SESSION INVARIANTS
  for (genvar s = 0; s < SESSIONS; s++) begin : g_session
    una_before_nxt :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) snd_nxt_reg[s] - snd_una_reg[s] < HALF);
    // New data stays inside the window and SYN and FIN add one each, so the data in
    // flight never exceeds the largest window plus those two.
    flight_bound :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET)
      {2'b00, ref_nxt[s] - ref_una[s]} <= {2'b00, wnd_peak[s]} + {{SEQ_WIDTH{1'b0}}, bumps[s]});
    window_below_half :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) wnd_peak[s] <= HALF - SEQ_WIDTH'(4));
    window_below_peak :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) ref_wnd[s] <= wnd_peak[s]);
    nxt_needs_event :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) saw_advance[s] || snd_nxt_reg[s] == last_nxt[s]);
    abort_keeps_nxt :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) !saw_abort_only[s] || snd_nxt_reg[s] == last_nxt[s]);
    new_data_advances :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) !saw_new_data[s] || snd_nxt_reg[s] == expect_nxt[s]);
    nxt_matches_reference :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) snd_nxt_reg[s] == ref_nxt[s]);
    una_matches_reference :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) snd_una_reg[s] == ref_una[s]);
    usable_register :
    assert property (@(posedge clk) disable iff (`MST_SEQ_ACCT_RESET) usable_reg[s] == exact_usable(
        ref_una[s], ref_nxt[s], ref_wnd[s]
    ));
  end

endmodule

bind mst_seq_acct mst_seq_acct_chk #(
    .SESSIONS (SESSIONS),
    .SEQ_WIDTH(SEQ_WIDTH),
    .SESSION_W(SESSION_W)
) u_chk (.*);

`undef MST_SEQ_ACCT_RESET
