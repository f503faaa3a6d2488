`verilator_config

// Build parameters and derived widths are shared by every module through the
// include files, so most modules leave some of them unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/include/*.vh"
