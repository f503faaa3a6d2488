# Clock and port budgets for the slice units

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays refer to a virtual clock that the layout aligns with the
# arrival of the unit's own tree, because the neighbouring units sit on
# branches of the same slice tree. The layout times each corner in a mode of
# its own, so the alignment takes the tree of that corner.
create_clock -name clk_port -period $clk_period

# Hold is checked on one edge, where jitter does not count, so it keeps a
# smaller margin than setup.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]
set hold_uncertainty 20
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_port}]

# Drive and load every port like a neighbouring unit
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]

# Each side of a port between two units gets 30% of the cycle. The two
# shares leave 40% of the cycle unclaimed, so a path that runs through two
# units is timed whole only by the slice synthesis.
set unit_max [expr {0.3 * $clk_period}]
set_input_delay -max $unit_max -clock clk_port [all_inputs -no_clocks]
set_output_delay -max $unit_max -clock clk_port [all_outputs]

# The minimum delays stand for a register of the neighbouring unit on the
# same tree at the same corner. An input changes no earlier than 20 ps after
# the earliest register of the tree takes the edge, which is less than the
# clock-to-output time of a register at the fast corner. An output must hold
# that long after the latest register takes the edge, so that the input
# delay of the neighbour stays true. The hold check already adds the hold
# uncertainty, so the minimum output delay is that uncertainty less 20 ps.
set unit_min 20
set_input_delay -min $unit_min -clock clk_port [all_inputs -no_clocks]
set_output_delay -min [expr {$hold_uncertainty - $unit_min}] -clock clk_port [all_outputs]

# Ports on the slice boundary keep the budgets of the slice constraints
set boundary_max [expr {0.4 * $clk_period}]
set_input_delay -max $boundary_max -clock clk_port [get_ports -quiet {fab_* mem_*}]
set_output_delay -max $boundary_max -clock clk_port [get_ports -quiet {mem_* slice_*}]

set flop_in [expr {0.15 * $clk_period}]
set_input_delay -max $flop_in -clock clk_port [get_ports -quiet {fab_ursp_* fab_udat_* fab_dout_gnt*}]
set_input_delay -max $flop_in -clock clk_port [get_ports -quiet {cfg_* regs_req_*}]

set fab_logic [expr {0.25 * $clk_period}]
set_input_delay -max $fab_logic -clock clk_port [get_ports -quiet {fab_req_*}]
set_output_delay -max $fab_logic -clock clk_port [get_ports -quiet {slice_dout_valid slice_dout_dest* slice_dout_flit*}]

# The unit reset comes straight from the slice reset synchronizer. Its net
# has no buffer tree before placement, so recovery and removal are left out
# there and the floorplan hook takes this exception back.
set_input_delay -max $flop_in -clock clk_port [get_ports rst_n]
set_false_path -from [get_ports rst_n]
