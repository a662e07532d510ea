UNIT_TESTS += test-order_path test-order_path_seed2 test-order_path_nospec
test-order_path:
	$(call sim_run,tb_mst_order_path,dv/unit/order_path/tb.f,1,)
test-order_path_seed2:
	$(call sim_run,tb_mst_order_path,dv/unit/order_path/tb.f,2,)

UNIT_TESTS += test-order_path-seed3
test-order_path-seed3:
	$(call sim_run,tb_mst_order_path,dv/unit/order_path/tb.f,3,)
test-order_path_nospec:
	$(call sim_run,tb_mst_order_path_nospec,dv/unit/order_path/tb.f,3,)

UNIT_TESTS += test-order_path_nospec-seed4 test-order_path_nospec-seed5
test-order_path_nospec-seed4:
	$(call sim_run,tb_mst_order_path_nospec,dv/unit/order_path/tb.f,4,)
test-order_path_nospec-seed5:
	$(call sim_run,tb_mst_order_path_nospec,dv/unit/order_path/tb.f,5,)
