# Clock and port constraints for the block and for one slice
#
# ASAP7 libraries time in picoseconds.

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports other than the clock and reset see a registered partner outside, so
# each side gets 40% of the cycle for its logic and wire.
set io_max [expr {0.4 * $clk_period}]
set io_min 20
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset is synchronized on deassertion inside the block, so its input
# path to the synchronizer's asynchronous pins is not timed.
set_false_path -from [get_ports rst_n]

set_load 2 [all_outputs]
