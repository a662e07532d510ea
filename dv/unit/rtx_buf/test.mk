UNIT_TESTS += test-rtx_buf
test-rtx_buf:
	$(call sim_run,tb_mst_rtx_buf,dv/unit/rtx_buf/tb.f,1,)

UNIT_TESTS += test-rtx_buf-seed2 test-rtx_buf-seed3
test-rtx_buf-seed2:
	$(call sim_run,tb_mst_rtx_buf,dv/unit/rtx_buf/tb.f,2,)
test-rtx_buf-seed3:
	$(call sim_run,tb_mst_rtx_buf,dv/unit/rtx_buf/tb.f,3,)

# An order frame aborted on its first word while the event before it waits
UNIT_TESTS += test-rtx_buf-abort-behind
test-rtx_buf-abort-behind:
	$(call sim_run,tb_mst_rtx_buf,dv/unit/rtx_buf/tb.f,1,+ABORT_BEHIND)

UNIT_TESTS += test-rtx_buf-abort-behind-seed2 test-rtx_buf-abort-behind-seed3
test-rtx_buf-abort-behind-seed2:
	$(call sim_run,tb_mst_rtx_buf,dv/unit/rtx_buf/tb.f,2,+ABORT_BEHIND)
test-rtx_buf-abort-behind-seed3:
	$(call sim_run,tb_mst_rtx_buf,dv/unit/rtx_buf/tb.f,3,+ABORT_BEHIND)
