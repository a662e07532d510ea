UNIT_TESTS += test-instr_trace
test-instr_trace:
	$(call sim_run,tb_mst_instr_trace,dv/unit/instr_trace/tb.f,1,)

UNIT_TESTS += test-instr_trace-seed2 test-instr_trace-seed3
test-instr_trace-seed2:
	$(call sim_run,tb_mst_instr_trace,dv/unit/instr_trace/tb.f,2,)
test-instr_trace-seed3:
	$(call sim_run,tb_mst_instr_trace,dv/unit/instr_trace/tb.f,3,)
