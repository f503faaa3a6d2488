`verilator_config

// Build parameters and derived widths are shared by every module through the
// include files, so most modules leave some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"

// The RAM wrappers widen addresses and data before slicing them for the
// chosen macro, so the top bits of these helper wires are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/kl_lib_ram_*.v" -match "*_ext*"
