UNIT_TESTS += test-dec_fmt
test-dec_fmt:
	$(call sim_run,tb_mst_dec_fmt,dv/unit/dec_fmt/tb.f,1,)

UNIT_TESTS += test-dec_fmt-seed2 test-dec_fmt-seed3
test-dec_fmt-seed2:
	$(call sim_run,tb_mst_dec_fmt,dv/unit/dec_fmt/tb.f,2,)
test-dec_fmt-seed3:
	$(call sim_run,tb_mst_dec_fmt,dv/unit/dec_fmt/tb.f,3,)

UNIT_TESTS += test-dec_fmt-random
test-dec_fmt-random:
	$(call sim_run_random,tb_mst_dec_fmt,dv/unit/dec_fmt/tb.f,2,mst_dec_fmt,)

UNIT_TESTS += test-dec_fmt-random-seed3 test-dec_fmt-random-seed4
test-dec_fmt-random-seed3:
	$(call sim_run_random,tb_mst_dec_fmt,dv/unit/dec_fmt/tb.f,3,mst_dec_fmt,)
test-dec_fmt-random-seed4:
	$(call sim_run_random,tb_mst_dec_fmt,dv/unit/dec_fmt/tb.f,4,mst_dec_fmt,)
