// Register bus and port assertions for mst_tmpl_store.
module mst_tmpl_store_chk (
    input wire         clk,
    input wire         rst,
    input wire         reg_req,
    input wire         reg_sel_template,
    input wire         template_reg_ack,
    input wire         template_reg_err,
    input wire         bld_tpl_rd_req,
    input wire         bld_tpl_rd_en,
    input wire [255:0] tpl_rd_data,
    input wire [  3:0] state_reg,
    input wire         ram_en,
    input wire         ram_we,
    input wire [511:0] valid_reg
);

  localparam [3:0] ST_IDLE = 4'd0;

  // ONE ANSWER PER REQUEST
  a_ack_pulse :
  assert property (@(posedge clk) disable iff ($sampled(rst)) template_reg_ack |=> !template_reg_ack);
  a_no_request_while_busy :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      reg_req && reg_sel_template |-> state_reg == ST_IDLE);
  a_err_with_ack :
  assert property (@(posedge clk) disable iff ($sampled(rst)) template_reg_err |-> template_reg_ack);
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |=> !template_reg_ack);

  // BUILDER PRIORITY
  a_builder_reads :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_tpl_rd_req |-> ram_en && !ram_we);
  a_read_requested :
  assert property (@(posedge clk) disable iff ($sampled(rst)) bld_tpl_rd_en |-> bld_tpl_rd_req);

  // ROWS HELD BETWEEN READS
  a_row_changes_after_read :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      !$isunknown($past(tpl_rd_data)) && tpl_rd_data != $past(tpl_rd_data) |->
      $past(bld_tpl_rd_en, 2));

  // VALID ONLY SET BY A COMMIT
  a_valid_from_commit :
  assert property (@(posedge clk) disable iff ($sampled(rst)) $countones(
      valid_reg
  ) > $countones(
      $past(valid_reg)
  ) |-> $past(
      state_reg
  ) == 4'd10);

endmodule

bind mst_tmpl_store mst_tmpl_store_chk u_chk (
    .clk             (clk),
    .rst             (rst),
    .reg_req         (reg_req),
    .reg_sel_template(reg_sel_template),
    .template_reg_ack(template_reg_ack),
    .template_reg_err(template_reg_err),
    .bld_tpl_rd_req  (bld_tpl_rd_req),
    .bld_tpl_rd_en   (bld_tpl_rd_en),
    .tpl_rd_data     (tpl_rd_data),
    .state_reg       (state_reg),
    .ram_en          (ram_en),
    .ram_we          (ram_we),
    .valid_reg       (valid_reg)
);
