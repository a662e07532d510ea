UNIT_TESTS += test-tx_sched
test-tx_sched:
	$(call sim_run,tb_mst_tx_sched,dv/unit/tx_sched/tb.f,1,)
