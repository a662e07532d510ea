UNIT_TESTS += test-frame_builder test-frame_builder-pt0 test-frame_builder-pt1 test-frame_builder-pt3
test-frame_builder:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,1,)

UNIT_TESTS += test-frame_builder-seed2 test-frame_builder-seed3
test-frame_builder-seed2:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,2,)
test-frame_builder-seed3:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,3,)
test-frame_builder-pt0:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,4,+pt_latency=0)

UNIT_TESTS += test-frame_builder-pt0-seed5 test-frame_builder-pt0-seed6
test-frame_builder-pt0-seed5:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,5,+pt_latency=0)
test-frame_builder-pt0-seed6:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,6,+pt_latency=0)
test-frame_builder-pt1:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,2,+pt_latency=1)

UNIT_TESTS += test-frame_builder-pt1-seed3 test-frame_builder-pt1-seed4
test-frame_builder-pt1-seed3:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,3,+pt_latency=1)
test-frame_builder-pt1-seed4:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,4,+pt_latency=1)
test-frame_builder-pt3:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,3,+pt_latency=3)

UNIT_TESTS += test-frame_builder-pt3-seed4 test-frame_builder-pt3-seed5
test-frame_builder-pt3-seed4:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,4,+pt_latency=3)
test-frame_builder-pt3-seed5:
	$(call sim_run,tb_mst_frame_builder,dv/unit/frame_builder/tb.f,5,+pt_latency=3)
