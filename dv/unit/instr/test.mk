UNIT_TESTS += test-instr
test-instr:
	$(call sim_run,tb_mst_instr,dv/unit/instr/tb.f,1,)

UNIT_TESTS += test-instr-random
test-instr-random:
	$(call sim_run_random,tb_mst_instr,dv/unit/instr/tb.f,2,mst_instr,)
