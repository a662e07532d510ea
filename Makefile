include tools/flow.mk

BUILD       := build
BUILDS      := default nospec noinstr
TOP         := mst_toe

UNIT_TESTS  :=
TOP_TESTS   :=
MUTANT_TESTS :=
-include $(sort $(wildcard dv/unit/*/test.mk))
-include dv/tests/tests.mk
-include dv/murphi/model.mk
-include dv/formal/formal.mk
-include syn/syn.mk
-include dv/coverage/coverage.mk

.PHONY: all lint test elab coverage formal mutants model synth pnr clean

RTL_F        := rtl/mst_toe.f
MACRO_MODELS_F := rtl/common/macro_models.f
MACRO_MODELS := $(wildcard rtl/common/macro_models/*.v)
PARAMS_default :=
PARAMS_nospec  := SPEC_EN=0
PARAMS_noinstr := INSTR_EN=0

all: lint test elab

test:
	dv/scripts/run_suite.sh $(UNIT_TESTS) $(TOP_TESTS)

lint: $(addprefix lint-,$(BUILDS)) lint-header

lint-header:
	cc -fsyntax-only -Wall -Wextra -Werror -x c sw/mst_toe_regs.h

lint-%:
	verilator --lint-only -Wall -F $(RTL_F) -F $(MACRO_MODELS_F) --top-module $(TOP) $(addprefix -G,$(PARAMS_$*))
	slang -q --top $(TOP) -F $(RTL_F) -F $(MACRO_MODELS_F) $(addprefix -G ,$(PARAMS_$*))

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call elab_check,$(TOP),$(RTL_F),$(MACRO_MODELS)) $(addprefix -G ,$(PARAMS_$*))

coverage: coverage-run

model: model-run

formal: formal-run

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
