UNIT_TESTS += test-tx_rate
test-tx_rate:
	$(call sim_run,tb_mst_tx_rate,dv/unit/tx_rate/tb.f,1,)

UNIT_TESTS += test-tx_rate-seed2 test-tx_rate-seed3
test-tx_rate-seed2:
	$(call sim_run,tb_mst_tx_rate,dv/unit/tx_rate/tb.f,2,)
test-tx_rate-seed3:
	$(call sim_run,tb_mst_tx_rate,dv/unit/tx_rate/tb.f,3,)
