UNIT_TESTS += test-dec_fmt
test-dec_fmt:
	$(call sim_run,tb_mst_dec_fmt,dv/unit/dec_fmt/tb.f,1,)

UNIT_TESTS += test-dec_fmt-random
test-dec_fmt-random:
	$(call sim_run_random,tb_mst_dec_fmt,dv/unit/dec_fmt/tb.f,2,mst_dec_fmt,)
