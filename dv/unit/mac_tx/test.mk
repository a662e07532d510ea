UNIT_TESTS += test-mac_tx
test-mac_tx:
	$(call sim_run,tb_mst_mac_tx,dv/unit/mac_tx/tb.f,1,)

UNIT_TESTS += test-mac_tx-seed2 test-mac_tx-seed3
test-mac_tx-seed2:
	$(call sim_run,tb_mst_mac_tx,dv/unit/mac_tx/tb.f,2,)
test-mac_tx-seed3:
	$(call sim_run,tb_mst_mac_tx,dv/unit/mac_tx/tb.f,3,)
