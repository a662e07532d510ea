UNIT_TESTS += test-rst_reply test-rst_reply-random
test-rst_reply:
	$(call sim_run,tb_mst_rst_reply,dv/unit/rst_reply/tb.f,1,)

UNIT_TESTS += test-rst_reply-seed2 test-rst_reply-seed3
test-rst_reply-seed2:
	$(call sim_run,tb_mst_rst_reply,dv/unit/rst_reply/tb.f,2,)
test-rst_reply-seed3:
	$(call sim_run,tb_mst_rst_reply,dv/unit/rst_reply/tb.f,3,)
test-rst_reply-random:
	$(call sim_run_random,tb_mst_rst_reply,dv/unit/rst_reply/tb.f,4,mst_rst_reply,)

UNIT_TESTS += test-rst_reply-random-seed5 test-rst_reply-random-seed6
test-rst_reply-random-seed5:
	$(call sim_run_random,tb_mst_rst_reply,dv/unit/rst_reply/tb.f,5,mst_rst_reply,)
test-rst_reply-random-seed6:
	$(call sim_run_random,tb_mst_rst_reply,dv/unit/rst_reply/tb.f,6,mst_rst_reply,)
