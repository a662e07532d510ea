module mst_seq_acct_formal (
    input logic        clk,
    input logic        rst,
    input logic        eng_una_valid,
    input logic        eng_una_session,
    input logic [ 7:0] eng_una,
    input logic [ 7:0] eng_wnd,
    input logic        eng_snd_init_valid,
    input logic [ 7:0] eng_snd_init,
    input logic        eng_snd_bump_valid,
    input logic        eng_snd_bump_session,
    input logic        eng_reset_stb,
    input logic        eng_reset_session,
    input logic        bld_txe_valid,
    input logic        bld_txe_session,
    input logic [ 2:0] bld_txe_kind,
    input logic [10:0] bld_txe_len,
    input logic        bld_txe_good,
    input logic        ord_uw_session,
    input logic        bld_sqa_session,
    input logic        eng_sqa_session
);

  localparam logic [7:0] WND_LIMIT = 8'd124;

  logic [16:0] sqa_uw_bytes;
  logic [16:0] sqa_uw_bytes_sch;
  logic [ 7:0] sqa_snd_nxt;
  logic [ 7:0] sqa_eng_snd_nxt;
  logic        sqa_uw_idle;
  logic        sqa_uw_idle_sch;

  // The second window port serves the assumption on the sender.
  mst_seq_acct #(
      .SESSIONS (2),
      .SEQ_WIDTH(8)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .eng_una_valid       (eng_una_valid),
      .eng_una_session     (eng_una_session),
      .eng_una             (eng_una),
      .eng_wnd             (eng_wnd),
      .eng_snd_init_valid  (eng_snd_init_valid),
      .eng_snd_init        (eng_snd_init),
      .eng_snd_bump_valid  (eng_snd_bump_valid),
      .eng_snd_bump_session(eng_snd_bump_session),
      .eng_reset_stb       (eng_reset_stb),
      .eng_reset_session   (eng_reset_session),
      .bld_txe_valid       (bld_txe_valid),
      .bld_txe_session     (bld_txe_session),
      .bld_txe_kind        (bld_txe_kind),
      .bld_txe_len         (bld_txe_len),
      .bld_txe_good        (bld_txe_good),
      .ord_uw_session      (ord_uw_session),
      .sqa_uw_bytes        (sqa_uw_bytes),
      .sqa_uw_idle         (sqa_uw_idle),
      .sch_uw_session      (bld_txe_session),
      .sqa_uw_bytes_sch    (sqa_uw_bytes_sch),
      .sqa_uw_idle_sch     (sqa_uw_idle_sch),
      .bld_sqa_session     (bld_sqa_session),
      .sqa_snd_nxt         (sqa_snd_nxt),
      .eng_sqa_session     (eng_sqa_session),
      .sqa_eng_snd_nxt     (sqa_eng_snd_nxt)
  );

  // ENVIRONMENT
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  wire new_data = bld_txe_valid && bld_txe_good && bld_txe_kind <= 3'd1;

  always_comb begin
    if (!started) assume (rst);
    // windows stay below half the space, as TCP's do
    assume (eng_wnd <= WND_LIMIT);
    // new data is sent only inside the usable window
    assume (!new_data || bld_txe_len <= 11'(sqa_uw_bytes_sch));
    // an open comes with its update, SND.UNA at most one behind
    assume (!eng_snd_init_valid || (eng_una_valid && 8'(eng_snd_init - eng_una) <= 8'd1));
    // SYN and FIN, once each per open
    assume (!eng_snd_bump_valid || dut.u_chk.bumps[eng_snd_bump_session] < 2'd3);
  end

endmodule
