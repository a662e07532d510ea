UNIT_TESTS += test-dma
test-dma:
	$(call sim_run,tb_mst_dma,dv/unit/dma/tb.f,1,)

UNIT_TESTS += test-dma-seed2 test-dma-seed3
test-dma-seed2:
	$(call sim_run,tb_mst_dma,dv/unit/dma/tb.f,2,)
test-dma-seed3:
	$(call sim_run,tb_mst_dma,dv/unit/dma/tb.f,3,)

UNIT_TESTS += test-dma-writes
test-dma-writes:
	$(call sim_run,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,1,)

UNIT_TESTS += test-dma-writes-seed2 test-dma-writes-seed3
test-dma-writes-seed2:
	$(call sim_run,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,2,)
test-dma-writes-seed3:
	$(call sim_run,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,3,)

UNIT_TESTS += test-dma-order-rate
test-dma-order-rate:
	$(call sim_run,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,1,+SWEEP)

UNIT_TESTS += test-dma-order-rate-seed2 test-dma-order-rate-seed3
test-dma-order-rate-seed2:
	$(call sim_run,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,2,+SWEEP)
test-dma-order-rate-seed3:
	$(call sim_run,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,3,+SWEEP)

UNIT_TESTS += test-dma-rx-rate
test-dma-rx-rate:
	$(call sim_run,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,1,+RX_RATE)

UNIT_TESTS += test-dma-rx-rate-seed2 test-dma-rx-rate-seed3
test-dma-rx-rate-seed2:
	$(call sim_run,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,2,+RX_RATE)
test-dma-rx-rate-seed3:
	$(call sim_run,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,3,+RX_RATE)

UNIT_TESTS += test-dma-writes-random
test-dma-writes-random:
	$(call sim_run_random,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,2,mst_dma,)

UNIT_TESTS += test-dma-writes-random-seed3 test-dma-writes-random-seed4
test-dma-writes-random-seed3:
	$(call sim_run_random,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,3,mst_dma,)
test-dma-writes-random-seed4:
	$(call sim_run_random,tb_mst_dma_writes,dv/unit/dma/tb_writes.f,4,mst_dma,)
