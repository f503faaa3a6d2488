# Clock and port budgets for one slice inside the block

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports without a budget of their own face the block boundary, so each side
# gets 40% of the cycle as in the block constraints.
set io_max [expr {0.4 * $clk_period}]
set io_min 20
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Inputs launched straight from fabric or register-block flops only cross
# the die, so they get 15% of the cycle for clock-to-output and wire.
set flop_in [expr {0.15 * $clk_period}]
set_input_delay -max $flop_in -clock clk [get_ports {fab_ursp_* fab_udat_* fab_dout_gnt*}]
set_input_delay -max $flop_in -clock clk [get_ports {cfg_* regs_req_*}]

# A request is offered from the head of a fabric queue after a slice
# compare, and the data beat only passes an AND-OR of the slices before the
# fabric register, so both sides of those ports get 25% of the cycle.
set fab_logic [expr {0.25 * $clk_period}]
set_input_delay -max $fab_logic -clock clk [get_ports {fab_req_*}]
set_output_delay -max $fab_logic -clock clk [get_ports {slice_dout_valid slice_dout_dest* slice_dout_flit*}]

# The reset is synchronized on deassertion inside the slice, so its input
# path to the synchronizer's asynchronous pins is not timed.
set_false_path -from [get_ports rst_n]

set_load 2 [all_outputs]
