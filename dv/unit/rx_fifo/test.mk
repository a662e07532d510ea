UNIT_TESTS += test-rx_fifo test-rx_fifo-seed2 test-rx_fifo-random
test-rx_fifo:
	$(call sim_run,tb_mst_rx_fifo,dv/unit/rx_fifo/tb.f,1,)
test-rx_fifo-seed2:
	$(call sim_run,tb_mst_rx_fifo,dv/unit/rx_fifo/tb.f,2,)

UNIT_TESTS += test-rx_fifo-seed3
test-rx_fifo-seed3:
	$(call sim_run,tb_mst_rx_fifo,dv/unit/rx_fifo/tb.f,3,)
test-rx_fifo-random:
	$(call sim_run_random,tb_mst_rx_fifo,dv/unit/rx_fifo/tb.f,4,mst_rx_fifo,)

UNIT_TESTS += test-rx_fifo-random-seed5 test-rx_fifo-random-seed6
test-rx_fifo-random-seed5:
	$(call sim_run_random,tb_mst_rx_fifo,dv/unit/rx_fifo/tb.f,5,mst_rx_fifo,)
test-rx_fifo-random-seed6:
	$(call sim_run_random,tb_mst_rx_fifo,dv/unit/rx_fifo/tb.f,6,mst_rx_fifo,)
