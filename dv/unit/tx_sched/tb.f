+incdir+../../../rtl/include
../../../rtl/common/mst_onehot_enc.v
../../../rtl/common/mst_prio_enc.v
../../../rtl/rtx/mst_sched_rr_pick.v
../../../rtl/rtx/mst_tx_sched.v
../../checkers/mst_tx_sched_chk.sv
tb_mst_tx_sched.sv
