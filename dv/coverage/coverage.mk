# Line and branch coverage of the RTL under Verilator

COV_OUT      ?= $(BUILD)/coverage
COV_FULL_OUT ?= $(BUILD)/coverage-full
COV_TESTS    ?= $(UNIT_TESTS) $(TOP_TESTS)
COV_SELECT   ?= dv/coverage/top_tests.txt
COV_MIN      ?= 90
COV_JOBS     ?= $(shell nproc)
COV_MAKEFILE := $(firstword $(MAKEFILE_LIST))

# Every test target calls the simulator through these two macros, so with COVERAGE=1
# the same targets build and run their testbenches under Verilator instead.
ifeq ($(COVERAGE),1)
sim_run = dv/coverage/sim.sh $@ $(2) $(1) $(3) 0 $(4)
sim_run_random = dv/coverage/sim.sh $@ $(2) $(1) $(3) 1 $(5)
endif

cov_env = COV_MAKEFILE=$(COV_MAKEFILE) COV_MIN=$(COV_MIN) COV_JOBS=$(COV_JOBS)

# Every unit test and the top-level tests chosen in COV_SELECT
.PHONY: coverage-run
coverage-run:
	$(cov_env) COV_OUT=$(COV_OUT) COV_SELECT=$(COV_SELECT) dv/coverage/run.sh $(COV_TESTS)

# Every test, then the check that the chosen tests still reach all that this run reaches.
# select.py writes COV_SELECT again from this run.
.PHONY: coverage-full
coverage-full:
	status=0; \
	$(cov_env) COV_OUT=$(COV_FULL_OUT) dv/coverage/run.sh $(COV_TESTS) || status=1; \
	dv/coverage/select.py --check $(COV_SELECT) $(COV_FULL_OUT) || status=1; \
	exit $$status
