+incdir+../../../rtl/include
+incdir+../../../rtl/checksum
../../../rtl/checksum/mst_csum_add16.v
../../../rtl/checksum/mst_csum_csa.v
../../../rtl/rtx/mst_hdr_image.v
../../../rtl/rtx/mst_frame_prep.v
../../../rtl/rtx/mst_frame_start.v
../../../rtl/rtx/mst_frame_header.v
../../../rtl/rtx/mst_frame_events.v
../../../rtl/rtx/mst_frame_builder.v
../../checkers/mst_frame_builder_chk.sv
tb_mst_frame_builder.sv
