UNIT_TESTS += test-common
test-common:
	$(call sim_run,tb_mst_common,dv/unit/common/tb.f,1,)

UNIT_TESTS += test-common-seed2 test-common-seed3
test-common-seed2:
	$(call sim_run,tb_mst_common,dv/unit/common/tb.f,2,)
test-common-seed3:
	$(call sim_run,tb_mst_common,dv/unit/common/tb.f,3,)
