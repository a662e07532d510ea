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
# The earliest arrival is taken at BC and the latest at WC.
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

# Port clock
# A unit times every port from the clock at its reference register, and the whole block from the
# ideal edge of clk_port. The check requires every port delay of a unit to name the reference.
set port_delays 0
set referenced_delays 0
set reference ""
set constraints [open $::env(RESULTS_DIR)/6_1_fill.sdc]
foreach line [split [read $constraints] "\n"] {
  if {![regexp {^set_(input|output)_delay } $line]} {
    continue
  }
  incr port_delays
  if {[regexp {\-reference_pin \[get_pins \{(\S+)\}\]} $line -> pin]} {
    incr referenced_delays
    set reference $pin
  }
}
close $constraints
puts $signoff "port_delays $port_delays"
puts $signoff "port_delays_referenced $referenced_delays"
if {$reference eq ""} {
  puts $signoff "port_latency_early 0"
  puts $signoff "port_latency_late 0"
} else {
  set reference_pin [get_pins $reference]
  puts $signoff "port_latency_early [get_property $reference_pin arrival_min_rise]"
  puts $signoff "port_latency_late [get_property $reference_pin arrival_max_rise]"
}
close $signoff

# Port paths
# These show the clock at the reference register as the final timing applies it.
set port_paths $::env(REPORTS_DIR)/6_port_paths.rpt
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -from [all_inputs -no_clocks] -format full_clock -corner $corner >> $port_paths
  report_checks -path_delay min -to [all_outputs] -format full_clock -corner $corner >> $port_paths
}
report_checks -path_delay max -from [all_inputs -no_clocks] -format full_clock >> $port_paths
report_checks -path_delay max -to [all_outputs] -format full_clock >> $port_paths

# Failing setup paths
# One line per start and end group with its count and worst slack in ps, bus bits folded, for the
# worst path into each endpoint. A register below the top is grouped with its instance.
proc fold_bits {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# A register's instance name without the suffix that synthesis appends ($_DFF_P_ and the like)
proc register_name {pin} {
  set name [get_full_name [get_cells -of_objects $pin]]
  regsub {\$.*$} $name {} name
  return [fold_bits $name]
}

set failing [open $::env(REPORTS_DIR)/6_failing_paths.txt w]
foreach corner $::env(CORNERS) {
  array unset group_count
  array unset group_worst
  set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0]
  foreach path $paths {
    set start_pin [get_property $path startpoint]
    set end_pin [get_property $path endpoint]
    if {[get_property $start_pin is_port]} {
      set start [fold_bits [get_full_name $start_pin]]
    } else {
      set start [register_name $start_pin]
    }
    if {[get_property $end_pin is_port]} {
      set end [fold_bits [get_full_name $end_pin]]
    } else {
      set end [register_name $end_pin]
      if {[regexp {^(.*)\.[^.]+$} $end -> above]} {
        set end "$above.*"
      }
    }
    set key "$start -> $end"
    set slack [expr {[$path slack] * 1e12}]
    if {![info exists group_count($key)]} {
      set group_count($key) 0
      set group_worst($key) $slack
    }
    incr group_count($key)
    if {$slack < $group_worst($key)} {
      set group_worst($key) $slack
    }
  }
  puts $failing "corner $corner endpoints [llength $paths]"
  foreach key [lsort [array names group_count]] {
    puts $failing [format "%s %9.1f %6d %s" $corner $group_worst($key) $group_count($key) $key]
  }
}
close $failing
