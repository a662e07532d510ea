UNIT_TESTS += test-timers
test-timers:
	$(call sim_run,tb_mst_timers,dv/unit/timers/tb.f,1,)
