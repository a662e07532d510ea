// Patch point and frame outcome assertions for mst_patcher.
module mst_patcher_chk (
    input wire        clk,
    input wire        rst,
    input wire        bld_valid,
    input wire [63:0] bld_data,
    input wire        bld_first,
    input wire        bld_last,
    input wire        bld_order,
    input wire [ 1:0] bld_tag,
    input wire [ 6:0] bld_payload_pos,
    input wire [ 6:0] bld_csum_pos,
    input wire        pt_valid,
    input wire [63:0] pt_data,
    input wire        pt_last,
    input wire        pt_abort,
    input wire        pt_done_valid,
    input wire [ 3:0] pt_rc_fail,
    input wire [ 1:0] ftag,
    input wire        post_last_reg
);

  // The lane map is prepared one word ahead, so no patched byte may sit in the first two words.
  localparam [6:0] FIRST_PATCH_POS = 7'd16;

  // BUILDER CONTRACT
  a_tag_matches_start :
  assert property (@(posedge clk) disable iff (rst)
      bld_valid && bld_first && bld_order |-> bld_tag == ftag);
  a_positions :
  assert property (@(posedge clk) disable iff (rst)
      bld_valid && bld_first && bld_order |->
      bld_payload_pos >= FIRST_PATCH_POS && bld_csum_pos >= FIRST_PATCH_POS);
  a_no_bubble :
  assert property (@(posedge clk) disable iff (rst)
      bld_valid && bld_order && !bld_last && !pt_abort |=> bld_valid);

  // PATCH POINT
  a_passthrough :
  assert property (@(posedge clk) disable iff (rst)
      bld_valid && !bld_order |-> pt_data == bld_data);
  a_abort_in_frame :
  assert property (@(posedge clk) disable iff (rst)
      pt_abort |-> (bld_valid && bld_order) || post_last_reg);
  a_abort_once :
  assert property (@(posedge clk) disable iff (rst) pt_abort |=> !pt_abort);
  a_post_last :
  assert property (@(posedge clk) disable iff (rst) post_last_reg |-> $past(pt_valid && pt_last));

  // OUTCOME
  a_done_once :
  assert property (@(posedge clk) disable iff (rst) pt_done_valid |=> !pt_done_valid);
  a_range_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(pt_rc_fail));

endmodule

bind mst_patcher mst_patcher_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .bld_valid      (bld_valid),
    .bld_data       (bld_data),
    .bld_first      (bld_first),
    .bld_last       (bld_last),
    .bld_order      (bld_order),
    .bld_tag        (bld_tag),
    .bld_payload_pos(bld_payload_pos),
    .bld_csum_pos   (bld_csum_pos),
    .pt_valid       (pt_valid),
    .pt_data        (pt_data),
    .pt_last        (pt_last),
    .pt_abort       (pt_abort),
    .pt_done_valid  (pt_done_valid),
    .pt_rc_fail     (pt_rc_fail),
    .ftag           (ftag),
    .post_last_reg  (post_last_reg)
);
