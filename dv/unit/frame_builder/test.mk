UNIT_TESTS += test-frame_builder test-frame_builder-pt0 test-frame_builder-pt1 test-frame_builder-pt3
test-frame_builder:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,1,)
test-frame_builder-pt0:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,4,+pt_latency=0)
test-frame_builder-pt1:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,2,+pt_latency=1)
test-frame_builder-pt3:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,3,+pt_latency=3)
