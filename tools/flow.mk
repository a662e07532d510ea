# Commands of the simulator, synthesis, layout and equivalence tools

SIM        ?= poppy
SYNTH      ?= gatesyn
PNR        ?= laypnr
EQUIV      ?= eqcheck

# The simulator keeps each compiled testbench in SIM_CACHE and checks its sources before reuse,
# so the tests of one testbench and option set compile it once. Concurrent runs may share it.
SIM_CACHE ?= build/sim_cache

# $(call sim_run,TOP,FILELIST,SEED,EXTRA): compile and run one testbench with assertions on
sim_run = $(SIM) sim -F $(2) --top $(1) --seed $(3) --timescale 1ns/1ps --cache $(SIM_CACHE) $(4) $(SIM_EXTRA)

# $(call sim_run_random,TOP,FILELIST,SEED,DUT_MODULE,EXTRA): the same from a random start state
sim_run_random = $(SIM) sim -F $(2) --top $(1) --seed $(3) --timescale 1ns/1ps --cache $(SIM_CACHE) \
	--two-state=random:$(3) --two-state-module $(4) $(5) $(SIM_EXTRA)

# $(call elab_check,TOP,FILELIST,TRUSTED): latches, loops, undriven and multiply driven nets refused;
# TRUSTED files (the models of the RAM macros) are read but not judged
elab_check = $(SYNTH) lint --top $(1) --rules chip --no-latches -F $(2) $(addprefix --ours ,$(3))

# compile only, used to tell a mutant that does not build from one that is caught
SIM_BUILD_ONLY := --lint-only

# A mutant's test ends at its hundredth error. A fault that fails an assertion on every cycle
# otherwise writes several gigabytes of log before the test ends.
SIM_ERROR_LIMIT := --stop-after-errors 100

# SYNTHESIS
SYNTH_THREADS ?= $(shell nproc)

# $(call synth_run,TOP,OUT_DIR,SDC,PARAMETERS): netlist, stages, reference and reports in OUT_DIR,
# from SYN_LIBS, SYN_DONT_USE and the RTL_ folders, with top parameters given as NAME=VALUE
synth_run = mkdir -p $(2) && \
	SYNTH_LIBS='$(SYN_LIBS)' SYNTH_DONT_USE='$(SYN_DONT_USE)' SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_INCLUDE_DIRS='$(RTL_INCLUDE_DIRS)' SYNTH_LIBRARY_DIRS='$(RTL_LIBRARY_DIRS)' SYNTH_PARAMETERS='$(4)' \
	SYNTH_SOURCES='$(call rtl_top_file,$(1))' \
	$(SYNTH) tools/synth.tcl $(1) $(2) $(3) >$(2)/synth.log 2>&1 || { tail -20 $(2)/synth.log; exit 1; }

# $(call synth_check,OUT_DIR): fails unless the result line shows the clock met as given
# A clock missed by far is relaxed by synthesis (FLOW-042), so that note fails the check as well.
synth_check = sed -n 's/^Note: \[FLOW-04[02]\] //p' $(1)/synth.log >$(1)/summary.txt && cat $(1)/summary.txt && \
	grep -q 'FLOW-040\] .* is met with ' $(1)/synth.log && ! grep -q 'FLOW-042' $(1)/synth.log

# LAYOUT
PNR_THREADS ?= $(shell nproc)

# $(call pnr_run,TOP,NETLIST,WORK_DIR,CONFIG,STAGE): the stock OpenROAD-flow-scripts on a synthesized netlist,
# up to STAGE (place, or the whole flow if none is given)
# The flow's own Makefile runs serially, as some of its files have no rule and appear only as a stage ends.
pnr_run = rm -rf $(3) && mkdir -p $(3) && cd $(3) && \
	MAKEFLAGS= $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(4)) PNR_TOP=$(1) \
	SYNTH_NETLIST_FILES=$(abspath $(2)) OPENROAD_EXE=$(shell command -v $(PNR)) NUM_CORES=$(PNR_THREADS) $(5) \
	>pnr.log 2>&1 || { tail -30 pnr.log; exit 1; }

# EQUIVALENCE
EQUIV_WALL_S ?= 1800
, := ,

# $(call equiv_job,GOLDEN,TOP): the job file of the checker on stdout, candidate in/net.v
equiv_job = echo "input_paths:"; echo "  - $(1)"; echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	echo "verilog_design1_top: '$(2)'"; echo "verilog_design2_top: '$(2)'"; \
	echo "liberty_files:"; printf "  - '%s'\n" $(SYN_LIBS); \
	echo "mode: replace"; echo "clock: ['clk']"; echo "report_json: equiv.json"; \
	echo "budget_wall_s: $(EQUIV_WALL_S)"

# $(call equiv_check,WORK_DIR): runs the job in WORK_DIR, and fails on any exit but 0
# The checker refuses inputs in its working folder and paths through links, so inputs lie in WORK_DIR/in.
equiv_check = cd $(1) && cd "$$(pwd -P)" && $(EQUIV) --config job.yaml >equiv.log 2>&1; \
	status=$$?; grep -h 'Verdict' equiv.log | tail -1; exit $$status

# $(call equiv_run,TOP,WORK_DIR,NETLIST,SYNTH_DIR): NETLIST against the reference that synthesis wrote
# from the same sources, with its stages as hints
equiv_run = rm -rf $(2) && mkdir -p $(2)/in && cp $(3) $(2)/in/net.v && \
	cp -r $(4)/stages $(4)/ref.v $(4)/ref.v.boxes $(2)/in/ && \
	{ $(call equiv_job,['in/ref.v'$(,) 'in/ref.v.boxes'],$(1)); echo "golden_x: free"; \
	  echo "coarse_cells: true"; echo "hints: ['in/stages']"; } >$(2)/job.yaml && \
	($(call equiv_check,$(2)))

# $(call equiv_from_reset,TOP,WORK_DIR,GOLDEN_NETLIST,NETLIST,SYNTH_DIR): two netlists of the same
# unit from different RTL, compared from two edges of rst, because the newer RTL may hold fewer
# registers
equiv_from_reset = rm -rf $(2) && mkdir -p $(2)/in && cp $(3) $(2)/in/ref.v && cp $(4) $(2)/in/net.v && \
	cp $(5)/ref.v.boxes $(2)/in/ && \
	{ $(call equiv_job,['in/ref.v'$(,) 'in/ref.v.boxes'],$(1)); echo "reset: {rst: 1}"; \
	  echo "reset_cycles: 2"; } >$(2)/job.yaml && \
	($(call equiv_check,$(2)))

# $(call equiv_netlists,TOP,WORK_DIR,GOLDEN_NETLIST,NETLIST,SYNTH_DIR): a routed netlist against the
# synthesized one that it was built from
equiv_netlists = rm -rf $(2) && mkdir -p $(2)/in && cp $(3) $(2)/in/ref.v && cp $(4) $(2)/in/net.v && \
	cp $(5)/ref.v.boxes $(2)/in/ && \
	{ $(call equiv_job,['in/ref.v'$(,) 'in/ref.v.boxes'],$(1)); } >$(2)/job.yaml && \
	($(call equiv_check,$(2)))

# GATE-LEVEL SIMULATION
# $(call gate_sim,TB_TOP,SOURCES): a netlist with the kit's cell models, timing off, from x
gate_sim = $(SIM) sim --top $(1) --seed 1 --timescale 1ns/1ps -nospecify $(2) $(GATE_CELL_MODELS)
