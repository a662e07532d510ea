UNIT_TESTS += test-checksum
test-checksum:
	$(call sim_run,tb_mst_checksum,dv/unit/checksum/tb.f,1,)

UNIT_TESTS += test-checksum-random
test-checksum-random:
	$(call sim_run_random,tb_mst_checksum,dv/unit/checksum/tb.f,2,mst_csum_acc64,)
