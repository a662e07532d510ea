UNIT_TESTS += test-axil_regs
test-axil_regs:
	$(call sim_run,tb_mst_axil_regs,dv/unit/axil_regs/tb.f,1,)

UNIT_TESTS += test-axil_regs-seed2 test-axil_regs-seed3
test-axil_regs-seed2:
	$(call sim_run,tb_mst_axil_regs,dv/unit/axil_regs/tb.f,2,)
test-axil_regs-seed3:
	$(call sim_run,tb_mst_axil_regs,dv/unit/axil_regs/tb.f,3,)
