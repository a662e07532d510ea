# Output hold margin
# Outputs are padded with 15 % of the tree's latency more than mst_toe.sdc asks, after the clock tree
# and again after global routing. Their capture clock is ideal, and the extracted layout found them
# faster at BC than these estimates, in the clock tree, in the wire to the port and in hold buffers
# that setup repair sized up (66 ps on the TCP engine, whose tree reaches the registers at 284 ps).
# output_margin_end.tcl sets the margin of the constraint file back before a step writes its own.
set tree_latency 0
foreach pin [get_pins -hierarchical -filter "is_clock" *] {
  if {[get_property [get_cells -of_objects $pin] is_sequential]} {
    set tree_latency [expr {max($tree_latency, [get_property $pin arrival_max_rise])}]
  }
}
set_clock_uncertainty -hold [expr {20 + 0.15 * $tree_latency}] [get_clocks clk_port]
