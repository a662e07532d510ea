UNIT_TESTS += test-instr
test-instr:
	$(call sim_run,tb_mst_instr,dv/unit/instr/tb.f,1,)

UNIT_TESTS += test-instr-seed2 test-instr-seed3
test-instr-seed2:
	$(call sim_run,tb_mst_instr,dv/unit/instr/tb.f,2,)
test-instr-seed3:
	$(call sim_run,tb_mst_instr,dv/unit/instr/tb.f,3,)

UNIT_TESTS += test-instr-random
test-instr-random:
	$(call sim_run_random,tb_mst_instr,dv/unit/instr/tb.f,2,mst_instr,)

UNIT_TESTS += test-instr-random-seed3 test-instr-random-seed4
test-instr-random-seed3:
	$(call sim_run_random,tb_mst_instr,dv/unit/instr/tb.f,3,mst_instr,)
test-instr-random-seed4:
	$(call sim_run_random,tb_mst_instr,dv/unit/instr/tb.f,4,mst_instr,)
