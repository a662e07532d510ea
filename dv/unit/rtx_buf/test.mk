UNIT_TESTS += test-rtx_buf
test-rtx_buf:
	$(call sim_run,tb_mst_rtx_buf,dv/unit/rtx_buf/tb.f,1,)
