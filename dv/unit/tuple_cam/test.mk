UNIT_TESTS += test-tuple_cam test-tuple_cam-random
test-tuple_cam:
	$(call sim_run,tb_mst_tuple_cam,dv/unit/tuple_cam/tb.f,1,)
test-tuple_cam-random:
	$(call sim_run_random,tb_mst_tuple_cam,dv/unit/tuple_cam/tb.f,4,mst_tuple_cam,)
