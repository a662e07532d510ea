set clock_period 2560
set port_delay_max [expr {0.30 * $clock_period}]
set port_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports
# The reset inputs get their delays from reset_delays.tcl once placement has buffered their nets.
set reset_ports [get_ports -quiet {rst rst_bus}]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_ports]
set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]
set_load 2 [all_outputs]
