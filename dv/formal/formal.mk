include dv/formal/units.mk

SEQ_ACCT_JOBS := seq_acct.prove

# The longest jobs are named first, so that make -j starts them first.
FORMAL_LONG_JOBS := seq_acct.prove order_throttle.prove rx_fifo.prove order_ctrl.bmc rx_fifo.bmc \
	order_ctrl.spec_protocol

.PHONY: formal-run
formal-run: $(addprefix formal-unit-,$(FORMAL_LONG_JOBS) \
	$(filter-out $(FORMAL_LONG_JOBS),$(FORMAL_UNIT_JOBS) $(SEQ_ACCT_JOBS)))
