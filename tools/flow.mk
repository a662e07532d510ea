# Commands of the simulator, synthesis, layout and equivalence tools

SIM        ?= poppy
SYNTH      ?= gatesyn
PNR        ?= laypnr
EQUIV      ?= eqcheck

# $(call sim_run,TOP,FILELIST,SEED,EXTRA): compile and run one testbench with assertions on
sim_run = $(SIM) sim -F $(2) --top $(1) --seed $(3) --timescale 1ns/1ps $(4) $(SIM_EXTRA)

# $(call sim_run_random,TOP,FILELIST,SEED,DUT_MODULE,EXTRA): the same from a random start state
sim_run_random = $(SIM) sim -F $(2) --top $(1) --seed $(3) --timescale 1ns/1ps \
	--two-state=random:$(3) --two-state-module $(4) $(5) $(SIM_EXTRA)

# $(call elab_check,TOP,FILELIST,TRUSTED): latches, loops, undriven and multiply driven nets refused;
# TRUSTED files (the models of the RAM macros) are read but not judged
elab_check = $(SYNTH) lint --top $(1) --rules chip --no-latches -F $(2) $(addprefix --ours ,$(3))

# compile only, used to tell a mutant that does not build from one that is caught
SIM_BUILD_ONLY := --lint-only
