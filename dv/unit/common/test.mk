UNIT_TESTS += test-common
test-common:
	$(call sim_run,tb_mst_common,dv/unit/common/tb.f,1,)
