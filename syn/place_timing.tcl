# Slack per corner
# The reset inputs are timed here only after the data paths, as the flow times them from clock
# tree synthesis on. Both sets of figures must be present and not negative.
set figures [open $::env(REPORTS_DIR)/place_timing.txt w]
foreach corner $::env(CORNERS) {
  puts $figures "setup_slack $corner [sta::worst_slack -max -corner $corner]"
  puts $figures "hold_slack $corner [sta::worst_slack -min -corner $corner]"
}

# Worst paths
# One line for each of the latest endpoints at WC and the earliest at BC, then the worst path
# of each in full.
proc report_worst_paths {paths} {
  report_tns -digits 1 >> $paths
  report_checks -path_delay max -corner WC -group_path_count 100 -endpoint_path_count 1 -format end >> $paths
  report_checks -path_delay min -corner BC -group_path_count 100 -endpoint_path_count 1 -format end >> $paths
  report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 >> $paths
  report_checks -path_delay min -corner BC -group_path_count 5 -endpoint_path_count 1 >> $paths
}
set paths $::env(REPORTS_DIR)/place_paths.rpt
close [open $paths w]
report_worst_paths $paths

# Reset ports
source [file join [file dirname [info script]] reset_delays.tcl]
foreach corner $::env(CORNERS) {
  puts $figures "reset_setup_slack $corner [sta::worst_slack -max -corner $corner]"
  puts $figures "reset_hold_slack $corner [sta::worst_slack -min -corner $corner]"
}
close $figures
set paths $::env(REPORTS_DIR)/place_reset_paths.rpt
close [open $paths w]
report_worst_paths $paths
