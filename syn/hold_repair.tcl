# Second hold pass
# The port clock launches inputs at the tree's BC latency, which is early against the registers at WC,
# and captures outputs at its WC latency, which is late at BC. Padding for that can run past the flow's
# default budget of buffers on blocks with wide ports, and on the template store past 60 % of its cells.
source [file dirname [info script]]/output_margin.tcl
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
source [file dirname [info script]]/output_margin_end.tcl
detailed_placement
check_placement -verbose

# Port paths
# These show the latency of the port clock as timing after the clock tree applies it.
report_checks -path_delay min -from [all_inputs -no_clocks] -format full_clock > $::env(REPORTS_DIR)/4_port_paths.rpt
report_checks -path_delay min -to [all_outputs] -format full_clock >> $::env(REPORTS_DIR)/4_port_paths.rpt
