UNIT_TESTS += test-session_table
test-session_table:
	$(call sim_run,tb_mst_session_table,dv/unit/session_table/tb.f,1,)
