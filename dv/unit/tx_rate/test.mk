UNIT_TESTS += test-tx_rate
test-tx_rate:
	$(call sim_run,tb_mst_tx_rate,dv/unit/tx_rate/tb.f,1,)
