UNIT_TESTS += test-hdr_write
test-hdr_write:
	$(call sim_run,tb_mst_hdr_write,dv/unit/hdr_write/tb.f,1,)

UNIT_TESTS += test-hdr_write-seed2 test-hdr_write-seed3
test-hdr_write-seed2:
	$(call sim_run,tb_mst_hdr_write,dv/unit/hdr_write/tb.f,2,)
test-hdr_write-seed3:
	$(call sim_run,tb_mst_hdr_write,dv/unit/hdr_write/tb.f,3,)
