# Second hold pass
# The flow's own repair stops at a buffer budget of 20 % of the cells, which blocks with wide
# ports and deep trees have run past.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement -verbose

# Port paths
# These show the clock at the reference register as timing after the clock tree applies it.
report_checks -path_delay min -from [all_inputs -no_clocks] -format full_clock > $::env(REPORTS_DIR)/4_port_paths.rpt
report_checks -path_delay min -to [all_outputs] -format full_clock >> $::env(REPORTS_DIR)/4_port_paths.rpt
