UNIT_TESTS += test-tcp_engine
test-tcp_engine:
	$(call sim_run,tb_mst_tcp_engine,dv/unit/tcp_engine/tb.f,1,)

UNIT_TESTS += test-tcp_engine-seed2 test-tcp_engine-seed3
test-tcp_engine-seed2:
	$(call sim_run,tb_mst_tcp_engine,dv/unit/tcp_engine/tb.f,2,)
test-tcp_engine-seed3:
	$(call sim_run,tb_mst_tcp_engine,dv/unit/tcp_engine/tb.f,3,)
