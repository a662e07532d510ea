UNIT_TESTS += test-send_mss
test-send_mss:
	$(call sim_run,tb_mst_send_mss,dv/unit/send_mss/tb.f,1,)

UNIT_TESTS += test-send_mss-seed2 test-send_mss-seed3
test-send_mss-seed2:
	$(call sim_run,tb_mst_send_mss,dv/unit/send_mss/tb.f,2,)
test-send_mss-seed3:
	$(call sim_run,tb_mst_send_mss,dv/unit/send_mss/tb.f,3,)
