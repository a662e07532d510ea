+incdir+../../../rtl/include
../../../rtl/host/mst_axil_regs.v
../../checkers/mst_axil_regs_chk.sv
tb_mst_axil_regs.sv
