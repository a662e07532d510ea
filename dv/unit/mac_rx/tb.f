+incdir+../../../rtl/include
../../../rtl/mac/mst_crc32_d64.v
../../../rtl/mac/mst_mac_rx.v
../../checkers/mst_mac_rx_chk.sv
tb_mst_mac_rx.sv
