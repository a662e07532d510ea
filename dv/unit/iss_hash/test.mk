UNIT_TESTS += test-iss_hash
test-iss_hash:
	$(call sim_run,tb_mst_iss_hash,dv/unit/iss_hash/tb.f,1,)

UNIT_TESTS += test-iss_hash-seed2 test-iss_hash-seed3
test-iss_hash-seed2:
	$(call sim_run,tb_mst_iss_hash,dv/unit/iss_hash/tb.f,2,)
test-iss_hash-seed3:
	$(call sim_run,tb_mst_iss_hash,dv/unit/iss_hash/tb.f,3,)
