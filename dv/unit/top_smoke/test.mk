UNIT_TESTS += test-top_smoke test-top_smoke-nospec test-top_smoke-noinstr test-top_smoke-random
test-top_smoke:
	$(call sim_run,tb_mst_top_smoke,dv/unit/top_smoke/tb.f,1,)
test-top_smoke-nospec:
	$(call sim_run,tb_mst_top_smoke_nospec,dv/unit/top_smoke/tb.f,2,)
test-top_smoke-noinstr:
	$(call sim_run,tb_mst_top_smoke_noinstr,dv/unit/top_smoke/tb.f,3,)
test-top_smoke-random:
	$(call sim_run_random,tb_mst_top_smoke,dv/unit/top_smoke/tb.f,4,mst_toe,)

UNIT_TESTS += test-top_smoke-random-seed5 test-top_smoke-random-seed6
test-top_smoke-random-seed5:
	$(call sim_run_random,tb_mst_top_smoke,dv/unit/top_smoke/tb.f,5,mst_toe,)
test-top_smoke-random-seed6:
	$(call sim_run_random,tb_mst_top_smoke,dv/unit/top_smoke/tb.f,6,mst_toe,)
