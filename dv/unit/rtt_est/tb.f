+incdir+../../../rtl/include
../../../rtl/tcp/mst_rtt_est.v
tb_mst_rtt_est.sv
