mst_rtt_est.v
mst_iss_hash.v
mst_timers.v
mst_tcp_compare.v
mst_tcp_update.v
mst_tcp_intake.v
mst_tcp_mirror.v
mst_tcp_rtt.v
mst_tcp_results.v
mst_tcp_engine.v
