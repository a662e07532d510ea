# Reset ports
# Same budget, clock and reference pin as the data inputs of mst_toe.sdc. Both are read back
# from the constraints in force, so that the two stay equal.
set reset_ports [get_ports -quiet {rst rst_bus}]
if {[llength $reset_ports] > 0} {
  set constraints [file join $::env(OBJECTS_DIR) reset_delays.sdc]
  write_sdc -no_timestamp $constraints
  set channel [open $constraints]
  set port_clock {}
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^set_input_delay .*-clock \[get_clocks \{(\S+)\}\]} $line -> clock]} {
      set port_clock [list -clock $clock]
      if {[regexp {\-reference_pin \[get_pins \{(\S+)\}\]} $line -> pin]} {
        lappend port_clock -reference_pin [get_pins $pin]
      }
      break
    }
  }
  close $channel
  if {$port_clock eq ""} {
    error "no input delay to take the reset delays from"
  }

  set reset_period [get_property [get_clocks clk] period]
  set_input_delay {*}$port_clock -max [expr {0.30 * $reset_period}] $reset_ports
  set_input_delay {*}$port_clock -min 20 $reset_ports
}
