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
# For the port budgets of the constraints: input by input, every output that the input reaches
# through logic and its latest path to a register, then every output's latest path from a register
set through $out_dir/through.txt
set to_registers $out_dir/inputs_to_registers.txt
close [open $through w]
close [open $to_registers w]
set names {}
foreach port [all_inputs -no_clocks] {
  regsub {\[[0-9]+\]$} [get_name $port] {} name
  if {[lsearch -exact $names $name] < 0} {
    lappend names $name
  }
}
foreach name $names {
  foreach file [list $through $to_registers] {
    set channel [open $file a]
    puts $channel "From $name"
    close $channel
  }
  report_checks -from [get_ports $name] -to [all_outputs] -path_count 2000 -format end >> $through
  report_checks -from [get_ports $name] -to [all_registers -data_pins] -path_count 1 -format end >> $to_registers
}
report_checks -from [all_registers -clock_pins] -to [all_outputs] -path_count 5000 -format end > $out_dir/registers_to_outputs.txt
