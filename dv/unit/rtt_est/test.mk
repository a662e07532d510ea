UNIT_TESTS += test-rtt_est
test-rtt_est:
	$(call sim_run,tb_mst_rtt_est,dv/unit/rtt_est/tb.f,1,)
