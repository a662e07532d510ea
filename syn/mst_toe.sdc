set clock_period 2560
set port_delay_max [expr {0.30 * $clock_period}]
set port_delay_min 20

# Clock latency at the registers per unit, in ps: the earliest at BC and the latest at WC
# Each pair spans the trees measured on two layouts of the unit, as the physical design note gives,
# with 5 % more on either side, because clock tree synthesis moves the tree with this latency. A design
# without an entry (the whole block) keeps its ports at the ideal edge of the port clock.
set register_latency {
  mst_mac_tx         {32 97}
  mst_mac_rx         {35 87}
  mst_axil_regs      {42 100}
  mst_dma            {65 160}
  mst_tx_sched       {44 149}
  mst_frame_builder  {68 151}
  mst_tcp_engine     {121 389}
  mst_session_table  {117 280}
  mst_timers         {30 77}
  mst_order_ctrl     {57 149}
  mst_rx_fifo        {116 285}
  mst_patcher        {76 196}
  mst_seq_acct       {102 237}
  mst_rx_parser      {95 245}
  mst_tmpl_store     {225 695}
  mst_instr          {112 388}
  mst_rtx_buf        {289 642}
}

# Design name
# current_design gives a name in OpenROAD and an object in synthesis.
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}

create_clock -name clk -period $clock_period [get_ports clk]

# Port clock
# The unit ports are timed against a virtual clock, because in the block they are driven and
# read by registers on the same clock tree. Its source latency spans the unit's own tree, and
# one constraint file serves both corners, so each check takes the end that is safe at both:
# inputs launch late (WC) for setup and early (BC) for hold, outputs capture early for setup
# and late for hold. A network latency would be lost once the clocks are propagated.
create_clock -name clk_port -period $clock_period
if {[dict exists $register_latency $design]} {
  lassign [dict get $register_latency $design] latency_early latency_late
  set_clock_latency -source -early $latency_early [get_clocks clk_port]
  set_clock_latency -source -late $latency_late [get_clocks clk_port]

  # Until the tree is built, the registers are timed as if it reached them at its latest.
  set_clock_latency $latency_late [get_clocks clk]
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
set_input_delay -clock clk_port -max $port_delay_max $data_inputs
set_input_delay -clock clk_port -min $port_delay_min $data_inputs
set_output_delay -clock clk_port -max $port_delay_max [all_outputs]
set_output_delay -clock clk_port -min $port_delay_min [all_outputs]
set_load 2 [all_outputs]
