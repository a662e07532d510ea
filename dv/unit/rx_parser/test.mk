UNIT_TESTS += test-rx_parser test-rx_parser-seed2 test-rx_parser-seed3 test-rx_parser-random
test-rx_parser:
	$(call sim_run,tb_mst_rx_parser,dv/unit/rx_parser/tb.f,1,)
test-rx_parser-seed2:
	$(call sim_run,tb_mst_rx_parser,dv/unit/rx_parser/tb.f,2,)
test-rx_parser-seed3:
	$(call sim_run,tb_mst_rx_parser,dv/unit/rx_parser/tb.f,3,)
test-rx_parser-random:
	$(call sim_run_random,tb_mst_rx_parser,dv/unit/rx_parser/tb.f,4,mst_rx_parser,)

UNIT_TESTS += test-rx_parser-random-seed5 test-rx_parser-random-seed6
test-rx_parser-random-seed5:
	$(call sim_run_random,tb_mst_rx_parser,dv/unit/rx_parser/tb.f,5,mst_rx_parser,)
test-rx_parser-random-seed6:
	$(call sim_run_random,tb_mst_rx_parser,dv/unit/rx_parser/tb.f,6,mst_rx_parser,)
