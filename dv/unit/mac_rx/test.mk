UNIT_TESTS += test-mac_rx test-mac_loop
test-mac_rx:
	$(call sim_run,tb_mst_mac_rx,dv/unit/mac_rx/tb.f,1,)
test-mac_loop:
	$(call sim_run,tb_mst_mac_loop,dv/unit/mac_rx/tb_loop.f,1,)
