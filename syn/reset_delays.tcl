# Reset ports
# Same budget as the data ports of mst_toe.sdc, taken from the port clock so that the two stay equal.
set reset_ports [get_ports -quiet {rst rst_bus}]
set reset_period [get_property [get_clocks clk_port] period]
if {[llength $reset_ports] > 0} {
  set_input_delay -clock clk_port -max [expr {0.30 * $reset_period}] $reset_ports
  set_input_delay -clock clk_port -min 20 $reset_ports
}
