set clock_period 2560
set port_delay_max [expr {0.30 * $clock_period}]
set port_delay_min 20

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

# Design name
# current_design gives a name in OpenROAD and an object in synthesis.
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_port -period $clock_period

# Port clock
# Synthesis keeps its clocks ideal and does not take -reference_pin, so it gets the same delays
# on clk_port, whose edge it places at the registers. The layout reads the reference pin, which
# fails the run if the register is missing.
set port_clock [list -clock clk_port]
if {[dict exists $reference_register $design] && [llength [info commands ::ord::get_db_block]] > 0} {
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
set_clock_uncertainty -hold 20 [get_clocks {clk clk_port}]

# Data ports
# The reset inputs get their delays from reset_delays.tcl once placement has buffered their nets.
set reset_ports [get_ports -quiet {rst rst_bus}]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_ports]
set_input_delay {*}$port_clock -max $port_delay_max $data_inputs
set_input_delay {*}$port_clock -min $port_delay_min $data_inputs
set_output_delay {*}$port_clock -max $port_delay_max [all_outputs]
set_output_delay {*}$port_clock -min $port_delay_min [all_outputs]
set_load 2 [all_outputs]
