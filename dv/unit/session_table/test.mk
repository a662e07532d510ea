UNIT_TESTS += test-session_table
test-session_table:
	$(call sim_run,tb_mst_session_table,dv/unit/session_table/tb.f,1,)

UNIT_TESTS += test-session_table-seed2 test-session_table-seed3
test-session_table-seed2:
	$(call sim_run,tb_mst_session_table,dv/unit/session_table/tb.f,2,)
test-session_table-seed3:
	$(call sim_run,tb_mst_session_table,dv/unit/session_table/tb.f,3,)
