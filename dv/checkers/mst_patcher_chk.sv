// Patch point and frame outcome assertions for mst_patcher.
module mst_patcher_chk (
    input wire        clk,
    input wire        rst,
    input wire        ord_fld_wr,
    input wire [ 1:0] ord_fld_tag,
    input wire [ 1:0] ord_fld_index,
    input wire        bld_valid,
    input wire [63:0] bld_data,
    input wire        bld_first,
    input wire        bld_last,
    input wire        bld_order,
    input wire [ 1:0] bld_tag,
    input wire [ 6:0] bld_payload_pos,
    input wire [ 6:0] bld_csum_pos,
    input wire [63:0] pt_data,
    input wire        pt_abort,
    input wire        pt_done_valid,
    input wire [ 3:0] pt_rc_fail,
    input wire [ 1:0] ftag,
    input wire        post_last_reg,
    input wire [ 3:0] frame_fld_en,
    input wire [ 7:0] frame_fld_kind,
    input wire        frame_slot_en,
    input wire        frame_trl_en,
    input wire [15:0] accepted
);

  // The lane map is prepared one word ahead, so no patched byte may sit in the first two words.
  localparam [6:0] FIRST_PATCH_POS = 7'd16;

  // BUILDER CONTRACT
  a_tag_matches_start :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_valid && bld_first && bld_order |-> bld_tag == ftag);
  a_positions :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_valid && bld_first && bld_order |->
      bld_payload_pos >= FIRST_PATCH_POS && bld_csum_pos >= FIRST_PATCH_POS);
  a_no_bubble :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_valid && bld_order && !bld_last && !pt_abort |=> bld_valid);

  // PATCH POINT
  a_passthrough :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      bld_valid && !bld_order |-> pt_data == bld_data);
  a_abort_in_frame :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      pt_abort |-> (bld_valid && bld_order) || post_last_reg);
  a_abort_once :
  assert property (@(posedge clk) disable iff ($sampled(rst)) pt_abort |=> !pt_abort);
  a_post_last :
  assert property (@(posedge clk) disable iff ($sampled(rst)) post_last_reg |-> $past(bld_valid && bld_last));

  // EARLY DEADLINES
  // A field due before the first data word is checked by order control at the start, so every
  // such field of a started frame was taken before the start edge.
  localparam [1:0] KIND_ASCII = 2'd2;

  logic [15:0] taken_last;  // FIELD taken on the last edge, per slot and field
  always_ff @(posedge clk) taken_last <= ord_fld_wr ? 16'd1 << {ord_fld_tag, ord_fld_index} : 16'd0;

  for (genvar g = 0; g < 4; g++) begin : g_early
    wire [3:0] slot_field = {ftag, g[1:0]};
    wire [3:0] margin = ((frame_fld_kind[g*2+:2] == KIND_ASCII) ? 4'd6 : 4'd2) +
        (frame_trl_en ? 4'd1 : 4'd0);
    wire early = frame_fld_en[g] && !frame_slot_en && {1'b0, bld_csum_pos[6:3]} < margin;
    wire in_before_start = accepted[slot_field] && !taken_last[slot_field];
    a_early_field_in :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        bld_valid && bld_first && bld_order && early |-> in_before_start);
  end

  // OUTCOME
  a_done_once :
  assert property (@(posedge clk) disable iff ($sampled(rst)) pt_done_valid |=> !pt_done_valid);
  a_range_onehot :
  assert property (@(posedge clk) disable iff ($sampled(rst)) $onehot0(pt_rc_fail));

endmodule

bind mst_patcher mst_patcher_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .ord_fld_wr     (ord_fld_wr),
    .ord_fld_tag    (ord_fld_tag),
    .ord_fld_index  (ord_fld_index),
    .bld_valid      (bld_valid),
    .bld_data       (bld_data),
    .bld_first      (bld_first),
    .bld_last       (bld_last),
    .bld_order      (bld_order),
    .bld_tag        (bld_tag),
    .bld_payload_pos(bld_payload_pos),
    .bld_csum_pos   (bld_csum_pos),
    .pt_data        (pt_data),
    .pt_abort       (pt_abort),
    .pt_done_valid  (pt_done_valid),
    .pt_rc_fail     (pt_rc_fail),
    .ftag           (ftag),
    .post_last_reg  (post_last_reg),
    .frame_fld_en   (frame_fld_en),
    .frame_fld_kind (fld_kind_reg[ftag]),
    .frame_slot_en  (frame_slot_en),
    .frame_trl_en   (frame_trl_en),
    .accepted       (accepted_view)
);
