include dv/formal/units.mk

SEQ_ACCT_JOBS := seq_acct.prove

.PHONY: formal-run
formal-run: formal-units $(addprefix formal-unit-,$(SEQ_ACCT_JOBS))
