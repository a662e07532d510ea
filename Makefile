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

all: lint test elab

test:
	dv/scripts/run_suite.sh $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
