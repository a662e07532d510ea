# Top-level tests, model and BFM self-tests, the seeded campaign

DV_OUT     := build/dv
DV_TB      := dv/tb/tb_top.f
DV_SEED    ?= 1
CAMPAIGN_FRAMES ?= 100000
DV_PCAP    := dv/scripts/pcap_check.sh

# $(call dv_top_test,TARGET,TEST,MIN_RETX,MAX_RETX,EXTRA): target test-top-TARGET runs +TEST=TEST
define dv_top_test
.PHONY: test-top-$(1)
test-top-$(1):
	@rm -rf $(DV_OUT)/$(1) && mkdir -p $(DV_OUT)/$(1)
	$$(call sim_run,tb_top,$(DV_TB),$(DV_SEED),+TEST=$(2) +OUTDIR=$(DV_OUT)/$(1) $(5))
	$(DV_PCAP) $(DV_OUT)/$(1) $(3) $(4)
TOP_TESTS += test-top-$(1)
endef

# The same from a random start state of the engine
define dv_top_test_random
.PHONY: test-top-$(1)
test-top-$(1):
	@rm -rf $(DV_OUT)/$(1) && mkdir -p $(DV_OUT)/$(1)
	$$(call sim_run_random,tb_top,$(DV_TB),$(DV_SEED),mst_toe,+TEST=$(2) +OUTDIR=$(DV_OUT)/$(1) $(5))
	$(DV_PCAP) $(DV_OUT)/$(1) $(3) $(4)
TOP_TESTS += test-top-$(1)
endef

# DIRECTED
$(eval $(call dv_top_test,open-close,open_close,0,0,))
$(eval $(call dv_top_test,open-close-scapy,open_close_scapy,0,0,))
$(eval $(call dv_top_test,order-conservative,order_conservative,0,0,))
$(eval $(call dv_top_test,order-spec-commit,order_spec_commit,0,0,))
$(eval $(call dv_top_test,order-spec-abort,order_spec_abort,0,0,))
$(eval $(call dv_top_test,abort-commit-same-beat,abort_commit_same_beat,0,0,))
$(eval $(call dv_top_test,field-deadline,field_deadline,0,0,))
$(eval $(call dv_top_test,field-deadline-abort,field_deadline_abort,0,0,))
$(eval $(call dv_top_test,csum-ffff,csum_ffff,0,0,))
$(eval $(call dv_top_test,seq-wrap-retx,seq_wrap_retx,1,3,))
$(eval $(call dv_top_test,retx-reloaded-template,retx_reloaded_template,1,3,))
$(eval $(call dv_top_test,reload-beside-abort,reload_beside_abort,0,0,))
$(eval $(call dv_top_test,rto-resend,rto_resend,1,3,))
$(eval $(call dv_top_test,dupack3,dupack3,1,1,))
$(eval $(call dv_top_test,rtt-estimator,rtt_estimator,0,0,))
$(eval $(call dv_top_test,zero-window,zero_window,0,0,))
$(eval $(call dv_top_test,persist-probe,persist_probe,0,any,))
$(eval $(call dv_top_test,persist-short-window,persist_short_window,0,any,))
$(eval $(call dv_top_test,short-window-probe,short_window_probe,0,0,))
$(eval $(call dv_top_test,short-window-spec,short_window_spec,0,0,))
$(eval $(call dv_top_test,short-window-late-commit,short_window_late_commit,0,0,))
$(eval $(call dv_top_test,short-window-uncommitted,short_window_uncommitted,0,0,))
$(eval $(call dv_top_test,short-window-host,short_window_host,0,0,))
$(eval $(call dv_top_test,blocked-arms-stream,blocked_arms_stream,0,0,))
$(eval $(call dv_top_test,status-fifo,status_fifo,0,0,))
$(eval $(call dv_top_test,fin-after-orders,fin_after_orders,0,0,))
$(eval $(call dv_top_test,reset-core,reset_core,0,0,))
$(eval $(call dv_top_test,reset-bus,reset_bus,0,0,))
$(eval $(call dv_top_test,regs-rst-core,regs_rst_core,0,0,))
$(eval $(call dv_top_test,regs-rst-bus,regs_rst_bus,0,0,))
$(eval $(call dv_top_test,latency-targets,latency_targets,0,0,))
$(eval $(call dv_top_test,sustained-rate,sustained_rate,0,0,))
$(eval $(call dv_top_test_random,reset-core-random,reset_core,0,0,))
$(eval $(call dv_top_test,rx-replies,rx_replies,0,0,))
$(eval $(call dv_top_test,rx-challenge,rx_challenge,0,0,))
$(eval $(call dv_top_test,rx-error-char,rx_error_char,0,0,))

# PROTOCOL CORNERS
$(eval $(call dv_top_test,unmatched-rst,unmatched_rst,0,0,))
$(eval $(call dv_top_test,syn-rcvd-listen,syn_rcvd_listen,0,0,))
$(eval $(call dv_top_test,vlan-mismatch,vlan_mismatch,0,0,))
$(eval $(call dv_top_test,challenge-ack-limit,challenge_ack_limit,0,0,))
$(eval $(call dv_top_test,rst-flood,rst_flood,0,0,))
$(eval $(call dv_top_test,host-mss,host_mss,0,0,))
$(eval $(call dv_top_test,reset-prepared-host,reset_prepared_host,0,0,))
$(eval $(call dv_top_test,header-after-write,header_after_write,0,0,))
$(eval $(call dv_top_test,retx-ack-race,retx_ack_race,1,any,))
$(eval $(call dv_top_test,retx-ack-host,retx_ack_host,1,any,))
$(eval $(call dv_top_test,order-event-flood,order_event_flood,0,0,))
$(eval $(call dv_top_test,ack-order-race,ack_order_race,0,0,+TIMEOUT=4000000))
$(eval $(call dv_top_test,ack-order-race-spec,ack_order_race,0,0,+SPECULATIVE +TIMEOUT=4000000))

# MSS OPTION AND CONGESTION WINDOW
$(eval $(call dv_top_test,syn-mss-default,syn_mss_default,0,0,))
$(eval $(call dv_top_test,cwnd-smss,cwnd_smss,0,0,))
$(eval $(call dv_top_test,cwnd-rto-smss,cwnd_rto_smss,1,1,))
$(eval $(call dv_top_test,cwnd-dupack-smss,cwnd_dupack_smss,1,1,))

# INITIAL SEQUENCE NUMBERS, RECEIVE WINDOW AND DMA WRITES
$(eval $(call dv_top_test,iss-rfc6528,iss_rfc6528,0,0,))
$(eval $(call dv_top_test,rx-silly-window,rx_silly_window,0,0,))
$(eval $(call dv_top_test,syn-data,syn_data,0,0,))
$(eval $(call dv_top_test,event-ring-slow-300,event_ring_slow_memory,0,0,+WRITE_LATENCY=300))
$(eval $(call dv_top_test,event-ring-slow-540,event_ring_slow_memory,0,0,+WRITE_LATENCY=540))
$(eval $(call dv_top_test,event-ring-slow-1000,event_ring_slow_memory,0,0,+WRITE_LATENCY=1000))

# Frames with wrong checksums are sent to the engine on purpose, so only its own frames are checked
.PHONY: test-top-parser-verdicts
test-top-parser-verdicts:
	@rm -rf $(DV_OUT)/parser-verdicts && mkdir -p $(DV_OUT)/parser-verdicts
	$(call sim_run,tb_top,$(DV_TB),$(DV_SEED),+TEST=parser_verdicts +OUTDIR=$(DV_OUT)/parser-verdicts)
	PCAP_NAMES=tx $(DV_PCAP) $(DV_OUT)/parser-verdicts 0 0
TOP_TESTS += test-top-parser-verdicts

# HOST RINGS
$(eval $(call dv_top_test,host-h2c,host_h2c,0,0,))
$(eval $(call dv_top_test,host-h2c-early-order,host_h2c,0,0,+EARLY_ORDERS))
$(eval $(call dv_top_test,host-persist-short,host_persist_short,0,any,))
$(eval $(call dv_top_test,host-sustained,host_sustained,0,0,))
$(eval $(call dv_top_test,host-c2h,host_c2h,0,0,))
$(eval $(call dv_top_test,host-events,host_events,0,0,))
$(eval $(call dv_top_test,host-axi-error,host_axi_error,0,0,))
$(eval $(call dv_top_test,host-reset-core,host_reset_core,0,0,))
$(eval $(call dv_top_test,host-reset-bus,host_reset_bus,0,0,))
$(eval $(call dv_top_test,host-rx-bus-reset,host_rx_bus_reset,0,0,+RX_RING_OFF))
$(eval $(call dv_top_test,host-rx-bus-reset-ring-off,host_rx_bus_reset,0,0,+RX_RING_OFF +CUT_ROUNDS=0))

# RELEASE BLOCKERS
$(eval $(call dv_top_test,host-segments-bus-reset,host_segments_bus_reset,0,0,+TIMEOUT=1500000))
$(eval $(call dv_top_test,ring-base-align,ring_base_align,0,0,+TX_BASE_LOW_BITS=4))
$(eval $(call dv_top_test,syn-ack-fin,syn_ack_fin,0,0,))
$(eval $(call dv_top_test,segment-behind-rst,segment_behind_rst,0,0,))

# RESET RULES OF THE HOST BUS
$(eval $(call dv_top_test,rx-entries-bus-reset,rx_entries_bus_reset,0,0,))
$(eval $(call dv_top_test,host-descriptors-bus-reset,host_descriptors_bus_reset,0,0,+TIMEOUT=1500000))
$(eval $(call dv_top_test,dma-register-bus-reset,dma_register_bus_reset,0,0,))

# INSTRUMENTATION
$(eval $(call dv_top_test,instr-counters,instr_counters,1,1,))
$(eval $(call dv_top_test,instr-timestamps,instr_timestamps,0,0,))
$(eval $(call dv_top_test,instr-registers,instr_registers,0,0,))
$(eval $(call dv_top_test,trace-triggers,trace_triggers,1,1,))
$(eval $(call dv_top_test,trace-wrap,trace_wrap,0,0,))
$(eval $(call dv_top_test,reset-arm-record,reset_arm_record,0,0,))
$(eval $(call dv_top_test,counter-read-events,counter_read_events,0,0,))

# ORDER PATH CORNERS
$(eval $(call dv_top_test,lane4-deadline,lane4_deadline,0,0,))
$(eval $(call dv_top_test,stale-persist,stale_persist,0,any,))
$(eval $(call dv_top_test,release-lookup,release_lookup,1,any,))
$(eval $(call dv_top_test,delack-abort,delack_abort,0,0,))
$(eval $(call dv_top_test,host-blocks,host_blocks,1,any,))

# COVER POINTS REACHED ON PURPOSE
$(eval $(call dv_top_test,spec-session-reset,spec_session_reset,0,0,))
$(eval $(call dv_top_test,order-reserve-full,order_reserve_full,0,any,+TIMEOUT=2000000))
$(eval $(call dv_top_test,reserve-same-edge,reserve_same_edge,0,any,+TIMEOUT=2000000))

# SHIPPED BUILDS WITHOUT SPECULATION OR INSTRUMENTATION
$(eval $(call dv_top_test,order-conservative-nospec,order_conservative,0,0,+define+MST_SPEC_EN=0))
$(eval $(call dv_top_test,order-conservative-noinstr,order_conservative,0,0,+define+MST_INSTR_EN=0))
$(eval $(call dv_top_test,order-spec-commit-nospec,order_spec_commit,0,0,+define+MST_SPEC_EN=0))
$(eval $(call dv_top_test,abort-commit-same-beat-nospec,abort_commit_same_beat,0,0,+define+MST_SPEC_EN=0))
$(eval $(call dv_top_test,instr-registers-noinstr,instr_registers,0,0,+define+MST_INSTR_EN=0))

# MESSAGE-RATE THROTTLE
$(eval $(call dv_top_test,thr-last-token,thr_last_token,0,0,))
$(eval $(call dv_top_test,thr-last-token-nospec,thr_last_token,0,0,+define+MST_SPEC_EN=0))
$(eval $(call dv_top_test,thr-last-token-noinstr,thr_last_token,0,0,+define+MST_INSTR_EN=0))
$(eval $(call dv_top_test,thr-returns,thr_returns,0,0,))
$(eval $(call dv_top_test,thr-spend-edge,thr_spend_edge,0,0,))
$(eval $(call dv_top_test,thr-return-edge,thr_return_edge,0,0,))
$(eval $(call dv_top_test,thr-burst-held,thr_burst_held,0,0,))
$(eval $(call dv_top_test,thr-host-race,thr_host_race,0,0,+TIMEOUT=1000000))
$(eval $(call dv_top_test,thr-host-share,thr_host_share,0,0,))
$(eval $(call dv_top_test,thr-host-spend-edge,thr_host_spend_edge,0,0,))
$(eval $(call dv_top_test,thr-host-behind,thr_host_behind,0,0,))
$(eval $(call dv_top_test,thr-from-reset,thr_from_reset,0,0,))
$(eval $(call dv_top_test_random,thr-from-reset-random,thr_from_reset,0,0,))
$(eval $(call dv_top_test,thr-mid-traffic,thr_mid_traffic,0,0,))
$(eval $(call dv_top_test,thr-host-persist,thr_host_persist,0,0,))
$(eval $(call dv_top_test,thr-counters,thr_counters,0,0,))
$(eval $(call dv_top_test,thr-tick-lowered,thr_tick_lowered,0,0,))
$(eval $(call dv_top_test,thr-burst-drop,thr_burst_drop,0,0,))
$(eval $(call dv_top_test,thr-registers,thr_registers,0,0,))

# THROTTLE UNDER LOAD
$(eval $(call dv_top_test,throttle-stream,throttle_stream,0,0,))
$(eval $(call dv_top_test,latency-targets-throttled,latency_targets,0,0,+THROTTLE=1))
$(eval $(call dv_top_test,sustained-rate-throttled,sustained_rate,0,0,+THROTTLE=1))

# SEEDED CAMPAIGN (a 3,000-frame slice runs in CI)
# The pcap check compares tshark's retransmission count with the engine's counters.
.PHONY: test-top-campaign-short campaign
test-top-campaign-short:
	@rm -rf $(DV_OUT)/campaign-short && mkdir -p $(DV_OUT)/campaign-short
	$(call sim_run,tb_top,$(DV_TB),$(DV_SEED),+TEST=campaign +FRAMES=3000 +OUTDIR=$(DV_OUT)/campaign-short)
	$(DV_PCAP) $(DV_OUT)/campaign-short 0 any $(DV_OUT)/campaign-short/engine_retransmits
TOP_TESTS += test-top-campaign-short

campaign:
	@rm -rf $(DV_OUT)/campaign && mkdir -p $(DV_OUT)/campaign
	$(call sim_run,tb_top,$(DV_TB),$(DV_SEED),+TEST=campaign +FRAMES=$(CAMPAIGN_FRAMES) +OUTDIR=$(DV_OUT)/campaign)
	$(DV_PCAP) $(DV_OUT)/campaign 0 any $(DV_OUT)/campaign/engine_retransmits

# SELF-TESTS OF THE MODEL AND THE BFMS
.PHONY: test-model-selftest test-bfm-selftest test-cases-current
test-model-selftest:
	@mkdir -p $(DV_OUT)/model_selftest
	$(call sim_run,mst_model_selftest,dv/tests/model_selftest.f,$(DV_SEED),+CASES=dv/tests/cases)

test-bfm-selftest:
	@rm -rf $(DV_OUT)/bfm_selftest && mkdir -p $(DV_OUT)/bfm_selftest
	$(call sim_run,mst_bfm_selftest,dv/tests/bfm_selftest.f,$(DV_SEED),+OUTDIR=$(DV_OUT)/bfm_selftest)
	$(DV_PCAP) $(DV_OUT)/bfm_selftest 2 2

# The committed scapy cases must match what the generator writes today
test-cases-current:
	@rm -rf $(DV_OUT)/cases && mkdir -p $(DV_OUT)/cases
	python3 dv/tests/cases/gen_cases.py $(DV_OUT)/cases
	python3 dv/tests/cases/gen_protocol_cases.py $(DV_OUT)/cases
	python3 dv/tests/cases/gen_release_cases.py $(DV_OUT)/cases
	diff -r -q --exclude='*.py' --exclude=__pycache__ dv/tests/cases $(DV_OUT)/cases

TOP_TESTS += test-model-selftest test-bfm-selftest test-cases-current
