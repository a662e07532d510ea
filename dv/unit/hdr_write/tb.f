+incdir+../../../rtl/include
+incdir+../../../rtl/checksum
../../../rtl/checksum/mst_csum_add16.v
../../../rtl/checksum/mst_csum_csa.v
../../../rtl/host/mst_axil_regs.v
../../../rtl/session/mst_session_table.v
../../../rtl/rtx/mst_hdr_image.v
../../../rtl/rtx/mst_frame_prep.v
../../../rtl/rtx/mst_frame_start.v
../../../rtl/rtx/mst_frame_header.v
../../../rtl/rtx/mst_frame_events.v
../../../rtl/rtx/mst_frame_builder.v
../../checkers/mst_axil_regs_chk.sv
../../checkers/mst_session_table_chk.sv
../../checkers/mst_frame_builder_chk.sv
tb_mst_hdr_write.sv
