UNIT_TESTS += test-rate_limit test-rate_limit-random
test-rate_limit:
	$(call sim_run,tb_mst_rate_limit,dv/unit/rate_limit/tb.f,1,)

UNIT_TESTS += test-rate_limit-seed2 test-rate_limit-seed3
test-rate_limit-seed2:
	$(call sim_run,tb_mst_rate_limit,dv/unit/rate_limit/tb.f,2,)
test-rate_limit-seed3:
	$(call sim_run,tb_mst_rate_limit,dv/unit/rate_limit/tb.f,3,)
test-rate_limit-random:
	$(call sim_run_random,tb_mst_rate_limit,dv/unit/rate_limit/tb.f,4,mst_rate_limit,)

UNIT_TESTS += test-rate_limit-random-seed5 test-rate_limit-random-seed6
test-rate_limit-random-seed5:
	$(call sim_run_random,tb_mst_rate_limit,dv/unit/rate_limit/tb.f,5,mst_rate_limit,)
test-rate_limit-random-seed6:
	$(call sim_run_random,tb_mst_rate_limit,dv/unit/rate_limit/tb.f,6,mst_rate_limit,)
