UNIT_TESTS += test-tmpl_store
test-tmpl_store:
	$(call sim_run,tb_mst_tmpl_store,dv/unit/tmpl_store/tb.f,1,)
