UNIT_TESTS += test-tcp_engine
test-tcp_engine:
	$(call sim_run,tb_mst_tcp_engine,dv/unit/tcp_engine/tb.f,1,)
