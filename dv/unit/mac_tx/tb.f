+incdir+../../../rtl/include
../../../rtl/mac/mst_crc32_d64.v
../../../rtl/mac/mst_mac_tx.v
../../checkers/mst_mac_tx_chk.sv
tb_mst_mac_tx.sv
