# Second hold pass
# The port clock launches inputs at the tree's BC latency, which is early against the registers at WC,
# and captures outputs at its WC latency, which is late at BC. Padding for that can run past the flow's
# default budget of buffers on blocks with wide ports, and on the template store past 60 % of its cells.
# Outputs are padded with 15 % of the tree's latency more than mst_toe.sdc asks. Their capture clock is
# ideal, and the extracted layout found them faster at BC than this estimate, in the clock tree and in
# the wire to the port (37 ps on the session table, whose tree reaches the registers at 266 ps). The
# margin of the constraint file is set back before the step ends.
set tree_latency 0
foreach pin [get_pins -hierarchical -filter "is_clock" *] {
  if {[get_property [get_cells -of_objects $pin] is_sequential]} {
    set tree_latency [expr {max($tree_latency, [get_property $pin arrival_max_rise])}]
  }
}
set hold_uncertainty 20
set_clock_uncertainty -hold [expr {$hold_uncertainty + 0.15 * $tree_latency}] [get_clocks clk_port]
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_port]
detailed_placement
check_placement -verbose

# Port paths
# These show the latency of the port clock as timing after the clock tree applies it.
report_checks -path_delay min -from [all_inputs -no_clocks] -format full_clock > $::env(REPORTS_DIR)/4_port_paths.rpt
report_checks -path_delay min -to [all_outputs] -format full_clock >> $::env(REPORTS_DIR)/4_port_paths.rpt
