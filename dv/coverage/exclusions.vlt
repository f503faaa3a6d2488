`verilator_config

// Coverage is measured on the RTL alone, so the testbench, the checkers and
// the reference model (every SystemVerilog file) are not instrumented. The
// RTL is Verilog-2005 in .v and .vh files.
coverage_off -file "*.sv"
coverage_off -file "*.svh"

// The macro models stand in for the PDK's SRAM macros in simulation, and
// synthesis takes the macros from their Liberty files instead.
coverage_off -file "*/rtl/lib/sim/*"

// The macro depth and width tables of the single-port RAM wrapper, constant
// functions that only run while the design elaborates.
coverage_off -file "*/rtl/lib/kl_lib_ram_sp.v" -lines 23-54

// The reset state of a set in the tag bank, a constant function that only
// sets a localparam while the design elaborates.
coverage_off -file "*/rtl/slice/kl_tag_bank.v" -lines 46-58

// Functions of included files keep their points here whatever this file
// says, so those files are left out by dv/coverage/exclusions.txt instead.
