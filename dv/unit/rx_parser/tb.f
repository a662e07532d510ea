+incdir+../../../rtl/include
../../../rtl/checksum/mst_csum_add16.v
../../../rtl/checksum/mst_csum_csa.v
../../../rtl/checksum/mst_csum_acc64.v
-F ../../../rtl/common/common.f
-F ../../../rtl/common/macro_models.f
-F ../../../rtl/rx/rx.f
../../checkers/mst_fifo_chk.sv
../../checkers/mst_tuple_cam_chk.sv
../../checkers/mst_rx_parser_chk.sv
../../checkers/mst_rx_verdict_chk.sv
../../checkers/mst_rx_fifo_chk.sv
tb_mst_rx_parser.sv
