+incdir+../../../rtl/include
+incdir+../iss_hash
../../../rtl/common/mst_fifo.v
../../../rtl/common/mst_ram_1r1w.v
../../../rtl/common/mst_rate_limit.v
../../../rtl/common/macro_models/fakeregfile_64x64.v
../../../rtl/common/macro_models/fakeregfile_128x64.v
../../../rtl/tcp/mst_rtt_est.v
../../../rtl/tcp/mst_iss_hash.v
../../../rtl/tcp/mst_timers.v
../../../rtl/tcp/mst_tcp_compare.v
../../../rtl/tcp/mst_tcp_update.v
../../../rtl/tcp/mst_tcp_intake.v
../../../rtl/tcp/mst_tcp_mirror.v
../../../rtl/tcp/mst_tcp_rtt.v
../../../rtl/tcp/mst_tcp_results.v
../../../rtl/tcp/mst_tcp_engine.v
../../checkers/mst_rate_limit_chk.sv
../../checkers/mst_iss_hash_chk.sv
../../checkers/mst_tcp_engine_chk.sv
../../checkers/mst_timers_chk.sv
tb_mst_tcp_engine.sv
