`verilator_config

// Build parameters and derived widths are shared by every module through the
// include files, so most modules leave some of them unused. Verilator reports
// these against the including module, so the waiver cannot name the files.
lint_off -rule UNUSEDPARAM

// The RAM wrappers widen addresses and data before slicing them for the
// chosen macro, and the last macro column may be wider than the data, so the
// top bits of these wires are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/kl_lib_ram_*.v" -match "*_ext*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/kl_lib_ram_*.v" -match "*row_rd*"

// The register block ignores PSTRB, PPROT and the byte offset inside a word,
// as the register specification states, so these inputs are left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kl_regs.v" -match "*apb_pstrb*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kl_regs.v" -match "*apb_pprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kl_regs.v" -match "*apb_paddr'[1:0]*"

// Slice windows hold no writable register, only the clear words, which look
// at bit 0 of the write data alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/kl_sregs.v" -match "*regs_req_wdata'[31:1]*"

// A one-slice build has a single window, so the register block never reads
// its slice select there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kl_regs.v" -match "*slice_sel_q*"

// Core numbers cross the slice boundary four bits wide in every build, and a
// slice of a smaller build reads only the bits its cores need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/kl_slice.v" -match "*fab_ursp_core*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/kl_slice.v" -match "*fab_udat_core*"

// The data array logs and counts its own corrected errors, so the per-line
// corrected flag that it also returns at D4 is not needed in the slice.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/kl_slice.v" -match "*dat_rsp_ce_d4*"

// Tracker retirement leaves the slice only through the bound testbench
// monitor, so the slice itself has no reader of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/kl_slice.v" -match "*trk_retire_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/kl_slice.v" -match "*trk_retire_idx*"

// The tracker of each memory grant leaves the slice only through the bound
// testbench monitor, so the slice itself has no reader of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/kl_slice.v" -match "*mbw_gnt_trk*"

// The released victim lines of the trackers are read only by the bound
// testbench monitor, for the reference model's chain order.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/kl_slice.v" -match "*trk_vic_gone*"

// The data-out unit grants from destination flags chosen a cycle ahead. The
// flags of the current entries are kept for the bound checker, which
// compares the two.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/kl_dout.v" -match "*has_line'*"
