FORMAL_UNITS_OUT := build/formal

# Jobs are UNIT.TASK, run from dv/formal/UNIT into build/formal/UNIT_TASK
FORMAL_UNIT_JOBS := \
	fifo.flop3 fifo.flop4 fifo.ram4 fifo.flop4_cover fifo.ram4_cover \
	order_ctrl.prove order_ctrl.bmc order_ctrl.cover order_ctrl.spec_protocol \
	rx_fifo.rows rx_fifo.bmc rx_fifo.cover rx_fifo.prove rx_fifo.small_cover \
	axi_iso.prove axi_iso.len3 axi_iso.len7 axi_iso.open8 axi_iso.cover axi_iso.cover8 \
	order_throttle.prove order_throttle.cover

formal_units_dir = $(word 1,$(subst ., ,$(1)))
formal_units_task = $(word 2,$(subst ., ,$(1)))

.PHONY: formal-units
formal-units: $(addprefix formal-unit-,$(FORMAL_UNIT_JOBS))

formal-unit-%:
	@mkdir -p $(FORMAL_UNITS_OUT)
	cd dv/formal/$(call formal_units_dir,$*) && \
	sby -f -d $(abspath $(FORMAL_UNITS_OUT))/$(subst .,_,$*) $(call formal_units_dir,$*).sby $(call formal_units_task,$*) \
	>$(abspath $(FORMAL_UNITS_OUT))/$(subst .,_,$*).log 2>&1 || { tail -20 $(abspath $(FORMAL_UNITS_OUT))/$(subst .,_,$*).log; exit 1; }
	@grep -h 'summary: Elapsed clock time\|DONE' $(FORMAL_UNITS_OUT)/$(subst .,_,$*).log
