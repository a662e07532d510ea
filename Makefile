include tools/flow.mk

BUILD       := build
BUILDS      := default nospec noinstr
TOP         := mst_toe

UNIT_TESTS  :=
TOP_TESTS   :=
MUTANT_TESTS :=
-include $(sort $(wildcard dv/unit/*/test.mk))
-include dv/tests/tests.mk

.PHONY: all lint test elab coverage formal mutants model synth pnr clean

RTL_F        := rtl/mst_toe.f
PARAMS_default :=
PARAMS_nospec  := SPEC_EN=0
PARAMS_noinstr := INSTR_EN=0

all: lint test elab

test:
	dv/scripts/run_suite.sh $(UNIT_TESTS) $(TOP_TESTS)

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall -F $(RTL_F) --top-module $(TOP) $(addprefix -G,$(PARAMS_$*))
	slang -q --top $(TOP) -F $(RTL_F) $(addprefix -G ,$(PARAMS_$*))

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call elab_check,$(TOP),$(RTL_F)) $(addprefix -G ,$(PARAMS_$*))

clean:
	rm -rf $(BUILD)
