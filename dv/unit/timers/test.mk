UNIT_TESTS += test-timers
test-timers:
	$(call sim_run,tb_mst_timers,dv/unit/timers/tb.f,1,)

UNIT_TESTS += test-timers-seed2 test-timers-seed3
test-timers-seed2:
	$(call sim_run,tb_mst_timers,dv/unit/timers/tb.f,2,)
test-timers-seed3:
	$(call sim_run,tb_mst_timers,dv/unit/timers/tb.f,3,)
