UNIT_TESTS += test-seq_acct
test-seq_acct:
	$(call sim_run,tb_mst_seq_acct,dv/unit/seq_acct/tb.f,1,)

UNIT_TESTS += test-seq_acct-seed2 test-seq_acct-seed3
test-seq_acct-seed2:
	$(call sim_run,tb_mst_seq_acct,dv/unit/seq_acct/tb.f,2,)
test-seq_acct-seed3:
	$(call sim_run,tb_mst_seq_acct,dv/unit/seq_acct/tb.f,3,)
