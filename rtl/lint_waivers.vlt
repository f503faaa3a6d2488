`verilator_config

// Build parameters and derived widths are shared by every module through the
// include files, so most modules leave some of them unused. Verilator reports
// these against the including module, so the waiver cannot name the files.
lint_off -rule UNUSEDPARAM

// The RAM wrappers widen addresses and data before slicing them for the
// chosen macro, so the top bits of these helper wires are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/kl_lib_ram_*.v" -match "*_ext*"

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
