set clock_period 2560
set hold_uncertainty 20

# Port budgets
# Every boundary net of the block is split between the unit that drives it and the unit that
# reads it, so that the output delay of one and the input delay of the other add up to the
# period. By default an input arrives 30 % into the cycle and an output leaves 70 % of it to
# the reader, because most outputs come straight from a register. Ports on a path that is
# combinational through a unit take their maximum delay from port_budget below instead.
set input_delay_max [expr {0.30 * $clock_period}]
set output_delay_max [expr {$clock_period - $input_delay_max}]

# The reader counts the hold margin once, on an input that arrives at least input_delay_min
# after the edge, so every output must hold that long and its own check adds no margin.
set input_delay_min 20
set output_delay_min [expr {$hold_uncertainty - $input_delay_min}]

# Reference registers
# In the block a unit's inputs are launched and its outputs captured by registers on the same
# clock tree as its own, so a unit times its ports from the clock at one of its own registers,
# at the corner being checked. Each is bit 0 of a register that drives an output of the unit
# directly (the sequence table of mst_seq_acct, which has none), is kept in every build and
# has no clock gate or special load, so its clock pin is a plain leaf of the unit's tree.
# A design without an entry (the whole block) keeps its ports at the ideal edge of clk_port.
set reference_register {
  mst_mac_tx         {tx_data_reg[0]}
  mst_mac_rx         {out_data_reg[0]}
  mst_axil_regs      {rdata_reg[0]}
  mst_dma            {u_h2c.len_reg[0]}
  mst_tx_sched       {prep_session_reg[0]}
  mst_frame_builder  {out_tcp_sum_reg[0]}
  mst_tcp_engine     {u_results.eng_rsp_seq[0]}
  mst_session_table  {stb_peer_ip[0]}
  mst_timers         {tmr_now[0]}
  mst_order_ctrl     {u_report.u_status.out_data_reg[0]}
  mst_rx_fifo        {out_data_reg[0]}
  mst_patcher        {payload_sum_reg[0]}
  mst_seq_acct       {snd_nxt_reg[0][0]}
  mst_rx_parser      {u_verdict.v_ack_reg[0]}
  mst_tmpl_store     {bld_row_reg[0]}
  mst_instr          {rec_out_reg[0]}
  mst_rtx_buf        {u_lookup.rtb_seg_seq[0]}
}

# FEED-THROUGH BUDGETS
# port_budget UNIT DELAY PORTS gives the maximum delay of some ports of one unit. Each port of
# the table has the other end of its net in the table too, with a delay that adds up to the
# period, except where that end is glue logic of the top. A unit's delay through the path is
# what is left of the period after the delays on both sides.
set port_budgets {}
proc port_budget {unit delay ports} {
  foreach port $ports {
    dict lappend ::port_budgets $unit $port $delay
  }
}

# Registered starts that the builder, the patcher and order control read through logic
port_budget mst_order_ctrl     2160 {ord_start ord_start_tag ord_start_session ord_start_lane4}
port_budget mst_session_table  2160 {stb_wscale stb_ts_offer stb_hop_match stb_vlan_on_vec stb_arp_valid}
port_budget mst_tcp_engine     2160 {eng_snd_wscale_ok eng_ts_on_vec eng_reset_session eng_reset_stb}
port_budget mst_tx_sched       2160 {sch_start sch_start_lane4 sch_prep_cancel}
port_budget mst_patcher        2160 {pt_rc_busy pt_rc_fail}
port_budget mst_mac_tx         2160 {mtx_next_lane4}
port_budget mst_frame_builder   400 {ord_start ord_start_tag ord_start_session ord_start_lane4 stb_wscale stb_ts_offer stb_hop_match
                                     stb_vlan_on_vec stb_arp_valid eng_snd_wscale_ok eng_ts_on_vec sch_start sch_start_lane4 sch_prep_cancel}
port_budget mst_patcher         400 {ord_start ord_start_tag}
port_budget mst_tx_sched        400 {ord_start mtx_next_lane4}
port_budget mst_seq_acct        400 {eng_reset_session eng_reset_stb}
port_budget mst_rtx_buf         400 {eng_reset_session eng_reset_stb}
port_budget mst_order_ctrl      400 {stb_vlan_on_vec eng_reset_session eng_reset_stb pt_rc_busy pt_rc_fail mtx_next_lane4}

# Frame lanes, formed by the builder from the start
port_budget mst_frame_builder  1360 {bld_data bld_pay_start}
port_budget mst_frame_builder  1510 {bld_payload_pos bld_csum_pos}
port_budget mst_frame_builder  1660 {bld_tag bld_keep bld_lane4 bld_last bld_valid bld_order bld_first
                                     bld_stb_session bld_eng_session}
port_budget mst_frame_builder  1910 {bld_seg_start bld_seg_cancel}
port_budget mst_patcher        1200 {bld_data}
port_budget mst_patcher        1050 {bld_payload_pos bld_csum_pos}
port_budget mst_patcher         900 {bld_tag bld_last bld_valid bld_order bld_first}
port_budget mst_rtx_buf        1200 {bld_pay_start}
port_budget mst_rtx_buf         650 {bld_seg_start bld_seg_cancel}
port_budget mst_session_table   900 {bld_stb_session}
port_budget mst_tcp_engine      900 {bld_eng_session}

# Lanes that the patcher passes unchanged, read straight from the builder
port_budget mst_mac_tx          900 {s_tx_valid s_tx_keep s_tx_first s_tx_last s_tx_lane4}
port_budget mst_rtx_buf        1050 {pt_payload_pos}
port_budget mst_rtx_buf         900 {pt_valid pt_keep pt_first pt_last pt_copy pt_tag}
port_budget mst_frame_builder   900 {pt_valid pt_last}
port_budget mst_instr           900 {pt_valid pt_first pt_copy pt_tag}

# Patched lanes and the done answer, behind the lanes and the start tag
port_budget mst_patcher         700 {pt_abort}
port_budget mst_patcher         630 {pt_done_valid pt_done_good}
port_budget mst_patcher        1060 {pt_data}
port_budget mst_patcher        1560 {pt_payload_len pt_session pt_done_code pt_done_tag}
port_budget mst_mac_tx         1860 {s_tx_abort}
port_budget mst_mac_tx         1500 {s_tx_data}
port_budget mst_rtx_buf        1860 {pt_abort}
port_budget mst_rtx_buf        1500 {pt_data}
port_budget mst_rtx_buf        1000 {pt_payload_len pt_session}
port_budget mst_frame_builder  1860 {pt_abort}
port_budget mst_order_ctrl     1930 {pt_done_valid pt_done_good}
port_budget mst_order_ctrl     1000 {pt_done_code pt_done_tag}

# Builder outputs behind the patcher's abort
port_budget mst_frame_builder   520 {bld_tpl_rd_en}
port_budget mst_frame_builder   360 {bld_rsp_done}
port_budget mst_tmpl_store     2040 {bld_tpl_rd_en}

# SND.NXT for the builder's session
port_budget mst_frame_builder  1760 {bld_sqa_session}
port_budget mst_seq_acct        800 {bld_sqa_session}
port_budget mst_seq_acct        900 {sqa_snd_nxt}
port_budget mst_frame_builder  1660 {sqa_snd_nxt}

# SND.NXT for the engine's session
port_budget mst_tcp_engine     2160 {eng_sqa_session}
port_budget mst_seq_acct        400 {eng_sqa_session}
port_budget mst_seq_acct       1610 {sqa_eng_snd_nxt}
port_budget mst_tcp_engine      950 {sqa_snd_nxt}

# Order control's window, through the sequence tables and back
port_budget mst_order_ctrl     1410 {ord_uw_session}
port_budget mst_seq_acct       1150 {ord_uw_session}
port_budget mst_seq_acct        650 {sqa_uw_idle sqa_uw_bytes}
port_budget mst_order_ctrl     1910 {sqa_uw_idle sqa_uw_bytes}

# The scheduler's host window, through the sequence tables and on to the throttle
port_budget mst_tx_sched       1910 {sch_uw_session}
port_budget mst_seq_acct        650 {sch_uw_session}
port_budget mst_seq_acct       1110 {sqa_uw_idle_sch sqa_uw_bytes_sch}
port_budget mst_tx_sched       1450 {sqa_uw_idle sqa_uw_bytes}
port_budget mst_tx_sched        810 {sch_thr_spend sch_thr_return}
port_budget mst_order_ctrl     1750 {sch_thr_spend sch_thr_return}

# Scheduler grants, the same cycle as the engine's requests
port_budget mst_tcp_engine     2160 {eng_ctrl_req eng_retx_req eng_sendable}
port_budget mst_tx_sched        400 {eng_ctrl_req eng_retx_req}
port_budget mst_order_ctrl      400 {eng_sendable}
port_budget mst_tx_sched        760 {sch_order_ok}
port_budget mst_tx_sched        890 {sch_thr_take}
port_budget mst_order_ctrl     1800 {sch_order_ok}
port_budget mst_order_ctrl     1670 {sch_thr_take}

# Head length of the scheduler's session
port_budget mst_tx_sched       1960 {sch_host_session}
port_budget mst_rtx_buf         600 {sch_host_session}
port_budget mst_rtx_buf        1490 {rtb_host_head_len}
port_budget mst_tx_sched       1070 {rtb_host_head_len}
port_budget mst_tx_sched       1610 {sch_rsp_take}

# Field writes, behind the window, the done answer and the strategy port
port_budget mst_tcp_engine     2260 {eng_data_ok}
port_budget mst_order_ctrl      300 {eng_data_ok}
port_budget mst_order_ctrl      250 {ord_fld_wr}
port_budget mst_order_ctrl     1460 {ord_fld_value ord_fld_index ord_fld_tag}
port_budget mst_patcher        2310 {ord_fld_wr}
port_budget mst_patcher        1100 {ord_fld_value ord_fld_index ord_fld_tag}

# Reservations, from the template store through order control to the buffer and back
port_budget mst_tmpl_store     1860 {tpl_meta_len tpl_meta_valid tpl_meta_fld_en tpl_meta_fld_limit}
port_budget mst_order_ctrl      700 {tpl_meta_len tpl_meta_valid tpl_meta_fld_en}
port_budget mst_patcher         700 {tpl_meta_len tpl_meta_fld_en tpl_meta_fld_limit}
port_budget mst_order_ctrl     1560 {ord_rsv_count}
port_budget mst_rtx_buf        1000 {ord_rsv_count}
port_budget mst_rtx_buf        1310 {rtb_rsv_ok}
port_budget mst_order_ctrl     1250 {rtb_rsv_ok}
port_budget mst_patcher        1250 {rtb_rsv_ok}
port_budget mst_instr          1250 {rtb_rsv_ok}
port_budget mst_order_ctrl     1210 {ord_open_req ord_rsv_req}
port_budget mst_order_ctrl     1210 {ord_meta_rd_en ord_meta_rd_addr}
port_budget mst_patcher        1350 {ord_open_req}
port_budget mst_instr          1350 {ord_open_req}
port_budget mst_rtx_buf        1350 {ord_rsv_req}
port_budget mst_tmpl_store     1350 {ord_meta_rd_en ord_meta_rd_addr}

# Outputs gated by rst or rst_bus
port_budget mst_rtx_buf        1330 {rtb_host_pending}
port_budget mst_rtx_buf        1340 {dma_seg_ready rtb_seg_ack rtb_pay_valid dma_dat_ready}
port_budget mst_tcp_engine     1230 {rtb_host_pending}
port_budget mst_order_ctrl     1230 {rtb_host_pending}
port_budget mst_tx_sched       1230 {rtb_host_pending}
port_budget mst_dma            1220 {dma_seg_ready dma_dat_ready}
port_budget mst_frame_builder  1220 {rtb_seg_ack rtb_pay_valid}
port_budget mst_dma            1140 {m_axi_rready}
port_budget mst_order_ctrl     1340 {s_strat_ready}
port_budget mst_axil_regs      1560 {s_axil_awready s_axil_wready s_axil_arready}
port_budget mst_dma            1560 {ins_rec_ready dma_reg_rdata dma_reg_err dma_rxf_release}
port_budget mst_instr          1000 {ins_rec_ready}
port_budget mst_axil_regs      1000 {dma_reg_rdata dma_reg_err}
port_budget mst_rx_fifo        1000 {dma_rxf_release}
port_budget mst_tcp_engine     1400 {prs_sum_ready}
port_budget mst_rx_parser      1160 {prs_sum_ready}

# The DMA's handshakes with the FIFO and the bus
port_budget mst_rx_fifo        2160 {rxf_c2h_valid rxf_c2h_data rxf_c2h_keep}
port_budget mst_dma             400 {rxf_c2h_valid rxf_c2h_data rxf_c2h_keep}
port_budget mst_dma            1560 {dma_dat_valid dma_dat_data dma_dat_error}
port_budget mst_dma            1610 {rxf_c2h_ready}
port_budget mst_dma            1440 {dma_seg_valid}
port_budget mst_rtx_buf        1000 {dma_dat_valid dma_dat_data dma_dat_error}
port_budget mst_rtx_buf        1120 {dma_seg_valid}
port_budget mst_rx_fifo         950 {rxf_c2h_ready}

# Registered outputs behind long logic, and lookups passed on
port_budget mst_tcp_engine     1610 {eng_rsp_peer_ip eng_rsp_peer_port eng_rsp_local_port}
port_budget mst_tcp_engine     1460 {eng_mss_wr_open eng_mss_wr_session}
port_budget mst_tcp_engine     1710 {eng_st_rto}
port_budget mst_session_table   850 {eng_st_rto}
port_budget mst_session_table  1560 {thr_rd_session}
port_budget mst_order_ctrl     1000 {thr_rd_session}
port_budget mst_order_ctrl     1710 {ord_evt_valid}
port_budget mst_instr           850 {ord_evt_valid}
port_budget mst_order_ctrl     1400 {thr_host_ok}
port_budget mst_tx_sched       1160 {thr_host_ok}
port_budget mst_dma            1660 {m_axi_araddr}

# Block ports on the same paths
port_budget mst_toe            1160 {s_strat_ready}
port_budget mst_toe            1300 {s_axil_awready s_axil_wready s_axil_arready}
port_budget mst_toe            1200 {m_axi_rready m_axi_wvalid m_axi_bready}
port_budget mst_toe            1610 {m_axi_araddr}

# Design name
# current_design gives a name in OpenROAD and an object in synthesis.
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}
set in_layout [expr {[llength [info commands ::ord::get_db_block]] > 0}]

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_port -period $clock_period

# Port clock
# Synthesis keeps its clocks ideal and does not take -reference_pin, so it gets the same delays
# on clk_port, whose edge it places at the registers. The layout reads the reference pin, which
# fails the run if the register is missing.
set port_clock [list -clock clk_port]
if {[dict exists $reference_register $design] && $in_layout} {
  set reference_pattern [string map {[ \\[ ] \\]} [dict get $reference_register $design]]
  set reference [get_pins -quiet "$reference_pattern*/CLK"]
  if {[llength $reference] != 1} {
    error "reference register [dict get $reference_register $design] of $design not found"
  }
  set port_clock [list -clock clk -reference_pin $reference]
}

# Uncertainty
# Hold gets its own margin of 20 ps. A hold check compares two arrivals of the same edge, so the
# period jitter that most of the setup margin stands for does not enter it.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_port}]

# Data ports
# The layout leaves the reset inputs to reset_delays.tcl until placement has buffered their
# nets, because the floorplan's repair would otherwise size cells against an unbuffered reset.
# Synthesis estimates those buffer trees and times the resets from the start.
set reset_ports [get_ports -quiet {rst rst_bus}]
set timed_inputs [all_inputs -no_clocks]
if {$in_layout} {
  set timed_inputs [delete_from_list $timed_inputs $reset_ports]
}
set_input_delay {*}$port_clock -max $input_delay_max $timed_inputs
set_input_delay {*}$port_clock -min $input_delay_min $timed_inputs
set_output_delay {*}$port_clock -max $output_delay_max [all_outputs]
set_output_delay {*}$port_clock -min $output_delay_min [all_outputs]
set_load 2 [all_outputs]

# Feed-through ports
if {[dict exists $port_budgets $design]} {
  foreach {name delay} [dict get $port_budgets $design] {
    set ports [get_ports -quiet $name]
    if {[llength $ports] == 0} {
      error "port budget of $design names no port $name"
    }
    foreach port $ports {
      if {[get_property $port direction] eq "input"} {
        set_input_delay {*}$port_clock -max $delay $port
      } else {
        set_output_delay {*}$port_clock -max $delay $port
      }
    }
  }
}
