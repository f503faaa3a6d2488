# Clock and port budgets for the stash unit inside the block

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# AXI ports face the block boundary and the operation bus runs to the far
# side of the die, so each side gets 40% of the cycle.
set io_max [expr {0.4 * $clk_period}]
set io_min 20
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Completions, queue credits, read data and configuration leave flops in
# the slices, the switch and the register block, so they only cross the die.
set flop_in [expr {0.15 * $clk_period}]
set_input_delay -max $flop_in -clock clk [get_ports {slice_stc_* slice_stq_credit* stash_ddat_* cfg_* slice_init_done*}]

set_false_path -from [get_ports rst_n]

set_load 2 [all_outputs]
