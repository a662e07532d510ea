UNIT_TESTS += test-order_throttle test-order_throttle-seed2
test-order_throttle:
	$(call sim_run,tb_mst_order_throttle,dv/unit/order_throttle/tb.f,1,)
test-order_throttle-seed2:
	$(call sim_run,tb_mst_order_throttle,dv/unit/order_throttle/tb.f,2,)

UNIT_TESTS += test-order_throttle-random test-order_throttle-random-seed4
test-order_throttle-random:
	$(call sim_run_random,tb_mst_order_throttle,dv/unit/order_throttle/tb.f,3,mst_order_throttle,)
test-order_throttle-random-seed4:
	$(call sim_run_random,tb_mst_order_throttle,dv/unit/order_throttle/tb.f,4,mst_order_throttle,)
