`verilator_config

// Testbench, checker and model sources are SystemVerilog (.sv, .svh) and the RTL is Verilog (.v, .vh).
// Counting only the RTL keeps the testbench tasks, which are inlined at every call, out of the build.
coverage_off -file "*.sv"
coverage_off -file "*.svh"
