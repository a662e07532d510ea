lassign $argv top out_dir sdc_file

# LIBRARIES
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)
set_thread_count $::env(SYNTH_THREADS)

# SOURCES
set rtl_options [list -top $top]
foreach dir $::env(SYNTH_INCLUDE_DIRS) {
  lappend rtl_options -include $dir
}
foreach dir $::env(SYNTH_LIBRARY_DIRS) {
  lappend rtl_options -library_dir $dir
}
foreach parameter $::env(SYNTH_PARAMETERS) {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$::env(SYNTH_SOURCES)

# BUILD
# Registers keep the polarity of the RTL so that the equivalence check can pair them.
set_design_rules -same_polarity
read_sdc $sdc_file
synthesize -stages $out_dir/stages

# RESULTS
write_netlist $out_dir/$top.v
write_reference -findings $out_dir/ref.v.found $out_dir/ref.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 4 > $out_dir/timing.txt

# PORT PATHS
# Paths from an input to an output, and every output's latest arrival, for the port budgets
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 2000 > $out_dir/feedthrough.txt
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 2000 -format end > $out_dir/feedthrough_end.txt
report_checks -to [all_outputs] -path_count 5000 -format end > $out_dir/outputs_end.txt
report_checks -from [all_inputs -no_clocks] -path_count 5000 -format end > $out_dir/inputs_end.txt
