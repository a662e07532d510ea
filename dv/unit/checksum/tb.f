+incdir+../../../rtl/include
+incdir+../../../rtl/checksum
../../../rtl/checksum/mst_csum_add16.v
../../../rtl/checksum/mst_csum_csa.v
../../../rtl/checksum/mst_csum_acc64.v
tb_mst_checksum.sv
