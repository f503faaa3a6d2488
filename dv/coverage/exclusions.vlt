`verilator_config

// Coverage is measured on the RTL alone, so the testbench, the checkers and
// the reference model (every SystemVerilog file) are not instrumented. The
// RTL is Verilog-2005 in .v and .vh files.
coverage_off -file "*.sv"
coverage_off -file "*.svh"

// The macro models stand in for the PDK's SRAM macros in simulation, and
// synthesis takes the macros from their Liberty files instead.
coverage_off -file "*/rtl/lib/sim/*"

// Constant functions that choose the RAM macros and build the SECDED check
// matrix while the design elaborates. Simulation never calls them.
coverage_off -file "*/rtl/include/kl_lib_ram_pick.vh"
coverage_off -file "*/rtl/include/kl_lib_ram_regfile_kinds.vh"
coverage_off -file "*/rtl/include/kl_lib_secded_fn.vh"

// The macro depth and width tables of the single-port RAM wrapper, which are
// constant functions too. Check these lines whenever the wrapper changes.
coverage_off -file "*/rtl/lib/kl_lib_ram_sp.v" -lines 23-54
