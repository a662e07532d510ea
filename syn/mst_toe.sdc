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
# port_budget UNIT PORT DELAY gives the maximum delay of one port (a pattern) of one unit.
# The two ends of a boundary net always appear together, and their delays add up to the period.
set port_budgets {}
proc port_budget {unit port delay} {
  dict lappend ::port_budgets $unit $port $delay
}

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
  foreach {pattern delay} [dict get $port_budgets $design] {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] == 0} {
      error "port budget $pattern of $design matches no port"
    }
    set inputs [get_ports -quiet $pattern -filter "direction == input"]
    set outputs [get_ports -quiet $pattern -filter "direction == output"]
    if {$in_layout} {
      set inputs [delete_from_list $inputs $reset_ports]
    }
    if {[llength $inputs] > 0} {
      set_input_delay {*}$port_clock -max $delay $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay {*}$port_clock -max $delay $outputs
    }
  }
}
