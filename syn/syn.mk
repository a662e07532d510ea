SYN_DIR := $(BUILD)/syn
PNR_DIR := $(BUILD)/pnr

# BLOCKS
# Synthesis takes every unit and then the whole block at full size. Layout goes unit by unit, because
# the whole block is far past 40,000 cells, and each build option adds the units whose logic it changes.
UNITS        := mst_mac_tx mst_mac_rx mst_axil_regs mst_dma mst_tx_sched mst_frame_builder \
	mst_tcp_engine mst_session_table mst_timers mst_order_ctrl mst_rx_fifo mst_patcher \
	mst_seq_acct mst_rx_parser mst_tmpl_store mst_instr mst_rtx_buf
SYNTH_BLOCKS ?= $(UNITS) mst_toe
PNR_BLOCKS   ?= $(UNITS)
# A block can be laid out at a reduced size with PNR_PARAMS_<block> := NAME=VALUE ..
EQUIV_BLOCKS ?= $(UNITS)
BUILD_OPTIONS := $(filter-out default,$(BUILDS))
SYN_SDC      := syn/mst_toe.sdc
PNR_CONFIG   := syn/config.mk

# ASAP7 SLOW CORNER
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_STD_LIBS  := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS    := fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeram7_2048x39 \
	fakeregfile_128x64 fakeregfile_64x64
SYN_LIBS      := $(SYN_STD_LIBS) $(SYN_MACROS:%=$(ASAP7_LIB_DIR)/%.lib)
SYN_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# SOURCES
# The macro models are for simulation only, so their folder is never searched.
RTL_LIBRARY_DIRS := $(patsubst %/,%,$(sort $(dir $(wildcard rtl/*/*.v))))
RTL_INCLUDE_DIRS := $(patsubst %/,%,$(sort $(dir $(wildcard rtl/*/*.vh))))
rtl_top_file = $(firstword $(wildcard rtl/$(1).v rtl/*/$(1).v))

.PHONY: synth pnr equiv gate

synth: $(addprefix synth-,$(SYNTH_BLOCKS) $(BUILD_OPTIONS))

synth-%:
	$(call synth_run,$*,$(SYN_DIR)/$*,$(SYN_SDC))
	$(call synth_check,$(SYN_DIR)/$*)

# A release also runs the gate-level checks, which the requirements count as part of the layout flow.
pnr: $(addprefix pnr-,$(PNR_BLOCKS) $(BUILD_OPTIONS)) gate

# $(call pnr_block,TOP,OUT_DIR,PARAMETERS): synthesis, layout, sign-off figures and both proofs
define pnr_block
	$(call synth_run,$(1),$(2)/syn,$(SYN_SDC),$(3))
	$(call synth_check,$(2)/syn)
	$(call pnr_run,$(1),$(2)/syn/$(1).v,$(2)/flow,$(PNR_CONFIG))
	$(call pnr_signoff,$(1),$(2))
endef

# $(call pnr_signoff,TOP,OUT_DIR): the check of the sign-off figures, then the proofs. The routed netlist
# is proved against the synthesized one, and that against the RTL read with the same parameters.
define pnr_signoff
	$(call pnr_check,$(2)/flow/reports/asap7/$(1)/base/signoff.txt)
	$(call equiv_run,$(1),$(2)/equiv_syn,$(2)/syn/$(1).v,$(2)/syn)
	$(call equiv_netlists,$(1),$(2)/equiv_pnr,$(2)/syn/$(1).v,$(2)/flow/results/asap7/$(1)/base/6_final.v,$(2)/syn)
endef

pnr-%:
	$(call pnr_block,$*,$(PNR_DIR)/$*,$(PNR_PARAMS_$*))

# The check and both proofs alone, on the layout that the target above left
pnr-signoff-%:
	$(call pnr_signoff,$*,$(PNR_DIR)/$*)

# $(call pnr_check,SIGNOFF): no negative slack at any corner, every net routed, no router violation, port
# delays present and either all or none from a reference register, and every figure reported
pnr_check = cat $(1) && awk '/_slack/ {count++; if ($$3 < 0) bad = 1} /^unrouted|^drc/ {count++; if ($$2 > 0) bad = 1} \
	/^port_delays/ {count++; value[$$1] = $$2} /^latency_|^port_latency_/ {count++} \
	END {if (value["port_delays"] == 0) bad = 1; \
	if (value["port_delays_referenced"] != 0 && value["port_delays_referenced"] != value["port_delays"]) bad = 1; \
	exit bad || count != 12}' $(1)

# EQUIVALENCE
equiv: $(addprefix equiv-,$(EQUIV_BLOCKS))

equiv-%: synth-%
	$(call equiv_run,$*,$(SYN_DIR)/$*/equiv,$(SYN_DIR)/$*/$*.v,$(SYN_DIR)/$*)

# PORT BUDGETS
# Every net between two units must split the period between the driver's output delay and the
# reader's input delay. The timers sit inside the engine and keep the default budget.
check-budgets:
	python3 syn/budgets.py $(SYN_SDC) rtl/mst_toe.v $(filter-out mst_timers,$(UNITS))

# BUILD OPTIONS
# Every build but the default (BUILDS, with its parameters in PARAMS_<build>) has synthesis, layout
# and proof targets for the blocks whose logic depends on it, with output one folder deeper
# (build/syn/nospec/mst_patcher). The reference of a proof is read with the same parameters in
# the same run as the netlist. A block that takes the option under other parameter names than
# the top gives them in PARAMS_<build>_<block>, as the top connects them.
OPTION_BLOCKS_nospec  := mst_order_ctrl mst_patcher
OPTION_BLOCKS_noinstr := mst_order_ctrl mst_axil_regs
PARAMS_noinstr_mst_axil_regs = INSTR_EN=0 COUNTER_PRESENT=0 TRACE_PRESENT=0
option_params = $(or $(PARAMS_$(1)_$(2)),$(PARAMS_$(1)))

define option_rules
.PHONY: synth-$(1) pnr-$(1) equiv-$(1)

synth-$(1): $$(addprefix synth-$(1)-,$$(OPTION_BLOCKS_$(1)))

synth-$(1)-%:
	$$(call synth_run,$$*,$$(SYN_DIR)/$(1)/$$*,$$(SYN_SDC),$$(call option_params,$(1),$$*))
	$$(call synth_check,$$(SYN_DIR)/$(1)/$$*)

pnr-$(1): $$(addprefix pnr-$(1)-,$$(OPTION_BLOCKS_$(1)))

pnr-$(1)-%:
	$$(call pnr_block,$$*,$$(PNR_DIR)/$(1)/$$*,$$(call option_params,$(1),$$*))

pnr-signoff-$(1)-%:
	$$(call pnr_signoff,$$*,$$(PNR_DIR)/$(1)/$$*)

equiv-$(1): $$(addprefix equiv-$(1)-,$$(OPTION_BLOCKS_$(1)))

equiv-$(1)-%: synth-$(1)-%
	$$(call equiv_run,$$*,$$(SYN_DIR)/$(1)/$$*/equiv,$$(SYN_DIR)/$(1)/$$*/$$*.v,$$(SYN_DIR)/$(1)/$$*)
endef

$(foreach option,$(BUILD_OPTIONS),$(eval $(call option_rules,$(option))))

# TIMING AFTER PLACEMENT
# A block is synthesized, floorplanned, placed and repaired for timing with the layout
# configuration, and its setup slack at WC and hold slack at BC are taken with placement
# parasitics (syn/place_timing.tcl), first without and then with the reset inputs timed.
# A missed clock in synthesis does not stop the run, because the placed figures decide.
PLACE_DIR := $(BUILD)/place

place-%:
	$(call synth_run,$*,$(PLACE_DIR)/$*/syn,$(SYN_SDC),$(PNR_PARAMS_$*))
	$(call synth_check,$(PLACE_DIR)/$*/syn) || echo "place-$*: synthesis missed the clock"
	$(call pnr_run,$*,$(PLACE_DIR)/$*/syn/$*.v,$(PLACE_DIR)/$*/flow,$(PNR_CONFIG),place_repair_timing)
	$(call place_check,$(PLACE_DIR)/$*/flow/reports/asap7/$*/base/place_timing.txt)

# $(call place_check,FIGURES): setup slack at WC and hold slack at BC, without and with the resets,
# all present and not negative
place_check = cat $(1) && awk '/^(reset_)?setup_slack WC |^(reset_)?hold_slack BC / {count++; if ($$3 < 0) bad = 1} \
	END {exit bad || count != 4}' $(1)

# SPLIT PROOFS
# A unit that was split into modules is proved equal to the same unit at SPLIT_BASE in three steps:
# each netlist against its own RTL, then the old netlist against the new one from reset. Renamed
# hierarchy leaves the checker no names to pair the old netlist with the new RTL directly.
SPLIT_DIR := $(BUILD)/split

equiv-split-%:
	@test -n "$(SPLIT_BASE)" || { echo "equiv-split: set SPLIT_BASE to the commit before the split"; exit 1; }
	rm -rf $(SPLIT_DIR)/$* && mkdir -p $(SPLIT_DIR)/$*/base
	git archive $(SPLIT_BASE) Makefile rtl syn tools | tar -x -C $(SPLIT_DIR)/$*/base
	$(MAKE) --no-print-directory -C $(SPLIT_DIR)/$*/base BUILD=build synth-$*
	$(call synth_run,$*,$(SPLIT_DIR)/$*/new,$(SYN_SDC))
	$(call equiv_run,$*,$(SPLIT_DIR)/$*/equiv_base,$(SPLIT_DIR)/$*/base/build/syn/$*/$*.v,$(SPLIT_DIR)/$*/base/build/syn/$*)
	$(call equiv_run,$*,$(SPLIT_DIR)/$*/equiv_new,$(SPLIT_DIR)/$*/new/$*.v,$(SPLIT_DIR)/$*/new)
	$(call equiv_from_reset,$*,$(SPLIT_DIR)/$*/equiv_split,$(SPLIT_DIR)/$*/new/$*.v,$(SPLIT_DIR)/$*/base/build/syn/$*/$*.v,$(SPLIT_DIR)/$*/new)

# SPLIT PROOFS BY INDUCTION
# Both commits are synthesized by their own flow, and the two netlists are compared by yosys-abc's
# dsec from one start state. Macro pins are paired by instance name after the renames in
# DSEC_MACRO_MAP_<unit>, each a prefix after the split and the prefix before it.
SPLIT_HEAD  ?= HEAD
DSEC_DIR    := $(BUILD)/split_dsec
DSEC_WALL_S ?= 1800
DSEC_MACRO_MAP_mst_tcp_engine := u_mirror.u_view_ram.=u_view_ram. u_mirror.u_status_ram.=u_status_ram. \
	u_mirror.u_scan_ram.=u_scan_ram.
DSEC_NETLIST_BASE = $(DSEC_DIR)/$*/base/build/syn/$*/$*.v
DSEC_NETLIST_HEAD = $(DSEC_DIR)/$*/head/build/syn/$*/$*.v

equiv-split-dsec-%:
	@test -n "$(SPLIT_BASE)" || { echo "equiv-split-dsec: set SPLIT_BASE to the commit before the split"; exit 1; }
	rm -rf $(DSEC_DIR)/$* && mkdir -p $(DSEC_DIR)/$*/base $(DSEC_DIR)/$*/head
	git archive $(SPLIT_BASE) Makefile rtl syn tools | tar -x -C $(DSEC_DIR)/$*/base
	git archive $(SPLIT_HEAD) Makefile rtl syn tools | tar -x -C $(DSEC_DIR)/$*/head
	$(MAKE) --no-print-directory -C $(DSEC_DIR)/$*/base BUILD=build synth-$*
	$(MAKE) --no-print-directory -C $(DSEC_DIR)/$*/head BUILD=build synth-$*
	$(MAKE) --no-print-directory dsec-netlists-$*

# The comparison alone, on the netlists that the target above left or on DSEC_NETLIST_HEAD given
# on the command line. Only the line "Networks are equivalent" passes, and a run past DSEC_WALL_S fails.
dsec-netlists-%:
	rm -rf $(DSEC_DIR)/$*/run && mkdir -p $(DSEC_DIR)/$*/run
	DSEC_TOP=$* DSEC_CELL_LIBS='$(SYN_STD_LIBS)' DSEC_MACRO_LIBS='$(SYN_MACROS:%=$(ASAP7_LIB_DIR)/%.lib)' \
	DSEC_MACRO_CELLS='fake*' DSEC_MACRO_MAP='$(DSEC_MACRO_MAP_$*)' DSEC_DIR=$(DSEC_DIR)/$*/run \
	DSEC_NETLISTS='$(abspath $(DSEC_NETLIST_BASE) $(DSEC_NETLIST_HEAD))' \
	yosys -q -l $(DSEC_DIR)/$*/run/yosys.log -c syn/split_dsec.tcl >/dev/null 2>&1 || \
		{ grep -m 5 ERROR $(DSEC_DIR)/$*/run/yosys.log; exit 1; }
	cd $(DSEC_DIR)/$*/run && for side in base head; do grep -v '^latch' $$side.map | cut -d' ' -f1,3,4 | sort >$$side.ports; done && \
		cmp -s base.ports head.ports || { echo "equiv-split-dsec: the two netlists have different ports"; exit 1; }
	cd $(DSEC_DIR)/$*/run && start=$$(date +%s) && \
	timeout $(DSEC_WALL_S) stdbuf -oL yosys-abc -c 'dsec -v base.aig head.aig' >dsec.log 2>&1; status=$$?; \
	echo "dsec: exit $$status after $$(( $$(date +%s) - start )) s"; grep 'Networks are' dsec.log; \
	grep -q 'Networks are equivalent' dsec.log || { $(call dsec_counterexample); }; \
	test $$status = 0 && grep -q 'Networks are equivalent' dsec.log

# On any other answer, BMC on a miter with one output per port bit looks for the first cycle and
# output that differ. ABC orders the ports of that miter by name, so the index is looked up in that order.
DSEC_BMC_FRAMES ?= 40
dsec_counterexample = timeout 600 yosys-abc -c 'miter -m base.aig head.aig; bmc3 -F $(DSEC_BMC_FRAMES); \
	write_cex -n counterexample.txt' >bmc.log 2>&1; \
	grep -a '^o[0-9]* ' base.aig | cut -d' ' -f2- | LC_ALL=C sort >outputs_by_name.txt; \
	sed -n 's/^Output \([0-9]*\) of miter .* in frame \([0-9]*\).*/\1 \2/p' bmc.log | while read output frame; do \
		echo "differs in cycle $$frame: $$(sed -n "$$((output + 1))p" outputs_by_name.txt)"; done

# GATE-LEVEL RESET CHECK
GATE_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate: gate-mst_mac_tx gate-mst_toe gate-top

gate-%: synth-%
	$(call gate_sim,tb_$*_gate,dv/gate/tb_$*_gate.sv $(SYN_DIR)/$*/$*.v $(MACRO_MODELS))

# One top-level test on the synthesized whole block, with the pcap checks of the RTL tests
GATE_TEST ?= order_conservative

gate-top: synth-mst_toe
	@rm -rf $(DV_OUT)/gate-top && mkdir -p $(DV_OUT)/gate-top
	$(call gate_sim,tb_top,-F dv/gate/tb_top_gate.f $(SYN_DIR)/mst_toe/mst_toe.v $(MACRO_MODELS) \
		+define+MST_GATE +TEST=$(GATE_TEST) +OUTDIR=$(DV_OUT)/gate-top)
	$(DV_PCAP) $(DV_OUT)/gate-top 0 0
