+incdir+../../../rtl/include
../../../rtl/rtx/mst_seq_acct.v
../../checkers/mst_seq_acct_chk.sv
tb_mst_seq_acct.sv
