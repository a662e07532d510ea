UNIT_TESTS += test-rtt_est
test-rtt_est:
	$(call sim_run,tb_mst_rtt_est,dv/unit/rtt_est/tb.f,1,)

UNIT_TESTS += test-rtt_est-seed2 test-rtt_est-seed3
test-rtt_est-seed2:
	$(call sim_run,tb_mst_rtt_est,dv/unit/rtt_est/tb.f,2,)
test-rtt_est-seed3:
	$(call sim_run,tb_mst_rtt_est,dv/unit/rtt_est/tb.f,3,)
