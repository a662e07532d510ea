+incdir+../../../rtl/include
+incdir+../../../rtl/checksum
../../../rtl/common/macro_models/fakeram7_256x256.v
../../../rtl/common/macro_models/fakeram7_256x32.v
../../../rtl/common/macro_models/fakeram_256x128.v
../../../rtl/common/macro_models/fakeram_256x64.v
../../../rtl/common/macro_models/fakeregfile_128x64.v
../../../rtl/common/macro_models/fakeregfile_64x64.v
../../../rtl/common/mst_ram_sp.v
../../../rtl/common/mst_ram_1r1w.v
../../../rtl/checksum/mst_csum_add16.v
../../../rtl/checksum/mst_csum_csa.v
../../../rtl/template/mst_tmpl_rules.v
../../../rtl/template/mst_tmpl_desc.v
../../../rtl/template/mst_tmpl_rows.v
../../../rtl/template/mst_tmpl_meta.v
../../../rtl/template/mst_tmpl_store.v
../../../rtl/order/mst_order_mpq.v
../../../rtl/order/mst_order_spec.v
../../../rtl/order/mst_order_arm.v
../../../rtl/order/mst_order_pick.v
../../../rtl/order/mst_order_slots.v
../../../rtl/order/mst_order_status_queue.v
../../../rtl/order/mst_order_report.v
../../../rtl/order/mst_order_throttle.v
../../../rtl/order/mst_order_ctrl.v
../../../rtl/patcher/mst_dec_fmt.v
../../../rtl/patcher/mst_patcher.v
../../checkers/mst_tmpl_store_chk.sv
../../checkers/mst_order_ctrl_chk.sv
../../checkers/mst_order_throttle_chk.sv
../../checkers/mst_patcher_chk.sv
tb_mst_order_path.sv
