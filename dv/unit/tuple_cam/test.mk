UNIT_TESTS += test-tuple_cam test-tuple_cam-random
test-tuple_cam:
	$(call sim_run,tb_mst_tuple_cam,dv/unit/tuple_cam/tb.f,1,)

UNIT_TESTS += test-tuple_cam-seed2 test-tuple_cam-seed3
test-tuple_cam-seed2:
	$(call sim_run,tb_mst_tuple_cam,dv/unit/tuple_cam/tb.f,2,)
test-tuple_cam-seed3:
	$(call sim_run,tb_mst_tuple_cam,dv/unit/tuple_cam/tb.f,3,)
test-tuple_cam-random:
	$(call sim_run_random,tb_mst_tuple_cam,dv/unit/tuple_cam/tb.f,4,mst_tuple_cam,)

UNIT_TESTS += test-tuple_cam-random-seed5 test-tuple_cam-random-seed6
test-tuple_cam-random-seed5:
	$(call sim_run_random,tb_mst_tuple_cam,dv/unit/tuple_cam/tb.f,5,mst_tuple_cam,)
test-tuple_cam-random-seed6:
	$(call sim_run_random,tb_mst_tuple_cam,dv/unit/tuple_cam/tb.f,6,mst_tuple_cam,)
