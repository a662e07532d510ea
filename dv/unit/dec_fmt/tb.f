+incdir+../../../rtl/include
../../../rtl/patcher/mst_dec_fmt.v
tb_mst_dec_fmt.sv
