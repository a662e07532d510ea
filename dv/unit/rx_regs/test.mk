UNIT_TESTS += test-rx_regs
test-rx_regs:
	$(call sim_run,tb_mst_rx_regs,dv/unit/rx_regs/tb.f,1,)

UNIT_TESTS += test-rx_regs-seed2 test-rx_regs-seed3
test-rx_regs-seed2:
	$(call sim_run,tb_mst_rx_regs,dv/unit/rx_regs/tb.f,2,)
test-rx_regs-seed3:
	$(call sim_run,tb_mst_rx_regs,dv/unit/rx_regs/tb.f,3,)
