# Reset ports
# Placement has buffered the reset nets, so they are timed here as from clock tree synthesis on.
source [file join [file dirname [info script]] reset_delays.tcl]

# Slack per corner
set figures [open $::env(REPORTS_DIR)/place_timing.txt w]
foreach corner $::env(CORNERS) {
  puts $figures "setup_slack $corner [sta::worst_slack -max -corner $corner]"
  puts $figures "hold_slack $corner [sta::worst_slack -min -corner $corner]"
}
close $figures

# Worst paths
# One line for each of the latest endpoints at WC and the earliest at BC, then the worst path
# of each in full.
set paths $::env(REPORTS_DIR)/place_paths.rpt
report_tns -digits 1 > $paths
report_checks -path_delay max -corner WC -group_path_count 100 -endpoint_path_count 1 -format end >> $paths
report_checks -path_delay min -corner BC -group_path_count 100 -endpoint_path_count 1 -format end >> $paths
report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 >> $paths
report_checks -path_delay min -corner BC -group_path_count 5 -endpoint_path_count 1 >> $paths
