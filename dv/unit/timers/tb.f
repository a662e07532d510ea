+incdir+../../../rtl/include
../../../rtl/tcp/mst_timers.v
../../checkers/mst_timers_chk.sv
tb_mst_timers.sv
