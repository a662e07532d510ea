UNIT_TESTS += test-seq_acct
test-seq_acct:
	$(call sim_run,tb_mst_seq_acct,dv/unit/seq_acct/tb.f,1,)
