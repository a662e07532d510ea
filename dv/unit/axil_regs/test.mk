UNIT_TESTS += test-axil_regs
test-axil_regs:
	$(call sim_run,tb_mst_axil_regs,dv/unit/axil_regs/tb.f,1,)
