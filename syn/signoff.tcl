set signoff [open $::env(REPORTS_DIR)/signoff.txt w]

# Slack per corner
foreach corner $::env(CORNERS) {
  puts $signoff "setup_slack $corner [sta::worst_slack -max -corner $corner]"
  puts $signoff "hold_slack $corner [sta::worst_slack -min -corner $corner]"
}

# Routed nets
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $signoff "nets $signal_nets"
puts $signoff "unrouted $unrouted_nets"

# Router violations
set drc_count 0
set drc_report [open $::env(REPORTS_DIR)/5_route_drc.rpt]
foreach line [split [read $drc_report] "\n"] {
  if {[string match "violation type*" $line]} {
    incr drc_count
  }
}
close $drc_report
puts $signoff "drc $drc_count"

# Clock latency at the registers
# The earliest arrival is taken at BC and the latest at WC, as the port clock of mst_toe.sdc uses them.
set latency_early ""
set latency_late ""
foreach pin [get_pins -hierarchical -filter "is_clock" *] {
  if {![get_property [get_cells -of_objects $pin] is_sequential]} {
    continue
  }
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  if {$latency_early eq "" || $early < $latency_early} {
    set latency_early $early
  }
  if {$latency_late eq "" || $late > $latency_late} {
    set latency_late $late
  }
}
puts $signoff "latency_early $latency_early"
puts $signoff "latency_late $latency_late"

# Port clock latency
# The check requires the tree above to lie within the latency that the ports were timed against.
set constraints [open $::env(RESULTS_DIR)/6_1_fill.sdc]
foreach line [split [read $constraints] "\n"] {
  if {[regexp {set_clock_latency -source -(early|late) (\S+) \[get_clocks \{?clk_port\}?\]} $line -> edge value]} {
    puts $signoff "port_latency_$edge $value"
  }
}
close $constraints
close $signoff

# Port paths
# These show the latency of the port clock as the final timing applies it.
set port_paths $::env(REPORTS_DIR)/6_port_paths.rpt
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -from [all_inputs -no_clocks] -format full_clock -corner $corner >> $port_paths
  report_checks -path_delay min -to [all_outputs] -format full_clock -corner $corner >> $port_paths
}
report_checks -path_delay max -from [all_inputs -no_clocks] -format full_clock >> $port_paths
report_checks -path_delay max -to [all_outputs] -format full_clock >> $port_paths
