yosys -import

# CELL FUNCTIONS
# The standard cells are read with their functions and flattened into the netlist. A flip-flop
# becomes a rising-edge register on the one clock, and the macros stay black boxes. Cells with no
# function (the clock gates) are skipped, so a netlist that uses one fails at hierarchy.
foreach library $::env(DSEC_CELL_LIBS) {
  read_liberty -ignore_miss_func $library
}
foreach library $::env(DSEC_MACRO_LIBS) {
  read_liberty -lib $library
}
design -save cells

# ONE AIGER FILE PER NETLIST
foreach side {base head} netlist $::env(DSEC_NETLISTS) {
  design -load cells
  read_verilog $netlist
  hierarchy -top $::env(DSEC_TOP)

  # Macro instances renamed to their names on the other side of the split
  tee -q -o $::env(DSEC_DIR)/$side.macros select -list t:$::env(DSEC_MACRO_CELLS)
  set handle [open $::env(DSEC_DIR)/$side.macros]
  set macros [split [string trim [read $handle]] "\n"]
  close $handle
  yosys cd $::env(DSEC_TOP)
  foreach macro $macros {
    set cell [string range $macro [string length $::env(DSEC_TOP)/] end]
    foreach {from to} [string map {= " "} $::env(DSEC_MACRO_MAP)] {
      if {[string first $from $cell] == 0} {
        yosys rename \\$cell \\$to[string range $cell [string length $from] end]
      }
    }
  }
  yosys cd ..

  # Macro pins become ports: outputs free inputs, inputs compared outputs
  flatten -noscopeinfo
  delete t:TAPCELL* t:FILLER* t:DECAP*
  expose -evert t:$::env(DSEC_MACRO_CELLS)

  # Every flip-flop state starts at zero, which is a register value of one in the QN cells
  dffunmap
  setundef -zero -init
  techmap
  opt -fast
  aigmap
  opt_clean
  tee -o $::env(DSEC_DIR)/$side.stat stat
  write_aiger -zinit -symbols -map $::env(DSEC_DIR)/$side.map $::env(DSEC_DIR)/$side.aig
}
