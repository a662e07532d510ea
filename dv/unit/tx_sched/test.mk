UNIT_TESTS += test-tx_sched test-tx_sched-seed2 test-tx_sched-seed3
test-tx_sched:
	$(call sim_run,tb_mst_tx_sched,dv/unit/tx_sched/tb.f,1,)
test-tx_sched-seed2:
	$(call sim_run,tb_mst_tx_sched,dv/unit/tx_sched/tb.f,2,)
test-tx_sched-seed3:
	$(call sim_run,tb_mst_tx_sched,dv/unit/tx_sched/tb.f,3,)
