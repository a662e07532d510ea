+incdir+../../../rtl/include
../../../rtl/checksum/mst_csum_add16.v
../../../rtl/checksum/mst_csum_csa.v
../../../rtl/session/mst_session_table.v
../../../rtl/host/mst_host_count.v
../../checkers/mst_session_table_chk.sv
tb_mst_session_table.sv
