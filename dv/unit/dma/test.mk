UNIT_TESTS += test-dma
test-dma:
	$(call sim_run,tb_mst_dma,dv/unit/dma/tb.f,1,)
