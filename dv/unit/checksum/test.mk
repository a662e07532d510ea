UNIT_TESTS += test-checksum
test-checksum:
	$(call sim_run,tb_mst_checksum,dv/unit/checksum/tb.f,1,)

UNIT_TESTS += test-checksum-seed2 test-checksum-seed3
test-checksum-seed2:
	$(call sim_run,tb_mst_checksum,dv/unit/checksum/tb.f,2,)
test-checksum-seed3:
	$(call sim_run,tb_mst_checksum,dv/unit/checksum/tb.f,3,)

UNIT_TESTS += test-checksum-random
test-checksum-random:
	$(call sim_run_random,tb_mst_checksum,dv/unit/checksum/tb.f,2,mst_csum_acc64,)

UNIT_TESTS += test-checksum-random-seed3 test-checksum-random-seed4
test-checksum-random-seed3:
	$(call sim_run_random,tb_mst_checksum,dv/unit/checksum/tb.f,3,mst_csum_acc64,)
test-checksum-random-seed4:
	$(call sim_run_random,tb_mst_checksum,dv/unit/checksum/tb.f,4,mst_csum_acc64,)
