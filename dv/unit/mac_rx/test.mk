UNIT_TESTS += test-mac_rx test-mac_loop
test-mac_rx:
	$(call sim_run,tb_mst_mac_rx,dv/unit/mac_rx/tb.f,1,)

UNIT_TESTS += test-mac_rx-seed2 test-mac_rx-seed3
test-mac_rx-seed2:
	$(call sim_run,tb_mst_mac_rx,dv/unit/mac_rx/tb.f,2,)
test-mac_rx-seed3:
	$(call sim_run,tb_mst_mac_rx,dv/unit/mac_rx/tb.f,3,)
test-mac_loop:
	$(call sim_run,tb_mst_mac_loop,dv/unit/mac_rx/tb_loop.f,1,)

UNIT_TESTS += test-mac_loop-seed2 test-mac_loop-seed3
test-mac_loop-seed2:
	$(call sim_run,tb_mst_mac_loop,dv/unit/mac_rx/tb_loop.f,2,)
test-mac_loop-seed3:
	$(call sim_run,tb_mst_mac_loop,dv/unit/mac_rx/tb_loop.f,3,)
