+incdir+../../../rtl/include
+incdir+../../../rtl/checksum
../../../rtl/common/mst_onehot_enc.v
../../../rtl/common/mst_prio_enc.v
../../../rtl/checksum/mst_csum_add16.v
../../../rtl/checksum/mst_csum_csa.v
../../../rtl/rtx/mst_sched_rr_pick.v
../../../rtl/rtx/mst_tx_sched.v
../../../rtl/rtx/mst_hdr_image.v
../../../rtl/rtx/mst_frame_prep.v
../../../rtl/rtx/mst_frame_start.v
../../../rtl/rtx/mst_frame_header.v
../../../rtl/rtx/mst_frame_events.v
../../../rtl/rtx/mst_frame_builder.v
../../../rtl/mac/mst_crc32_d64.v
../../../rtl/mac/mst_mac_tx.v
../../checkers/mst_tx_sched_chk.sv
../../checkers/mst_frame_builder_chk.sv
../../checkers/mst_mac_tx_chk.sv
tb_mst_tx_rate.sv
