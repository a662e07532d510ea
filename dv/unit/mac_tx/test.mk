UNIT_TESTS += test-mac_tx
test-mac_tx:
	$(call sim_run,tb_mst_mac_tx,dv/unit/mac_tx/tb.f,1,)
