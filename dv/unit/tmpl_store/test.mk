UNIT_TESTS += test-tmpl_store
test-tmpl_store:
	$(call sim_run,tb_mst_tmpl_store,dv/unit/tmpl_store/tb.f,1,)

UNIT_TESTS += test-tmpl_store-seed2 test-tmpl_store-seed3
test-tmpl_store-seed2:
	$(call sim_run,tb_mst_tmpl_store,dv/unit/tmpl_store/tb.f,2,)
test-tmpl_store-seed3:
	$(call sim_run,tb_mst_tmpl_store,dv/unit/tmpl_store/tb.f,3,)
