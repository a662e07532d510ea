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
close $signoff
