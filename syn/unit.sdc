# CLOCK
# ASAP7 libraries count time in picoseconds: 3000 ps is 333 MHz.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# BOUNDARY BUDGET
# A unit inside the block gets 40% of the cycle on each side of its ports, and
# the wires and glue logic between two units get the remaining 20%. So an
# input arrives 60% into the cycle and an output is due 60% before its end.
# Paths that pass a unit without a register get only the glue share and fail
# here; the timing of the assembled block tells whether they meet the clock.
# The minimum delays are zero on both sides of a border. An output must hold
# until the clock edge and an input may change at the edge, so each unit
# covers its own part of the hold check and a border that passes in both
# unit runs holds in the block by at least the clock uncertainty.
set budget_in [expr {0.60 * $clock_period}]
set budget_out [expr {0.60 * $clock_period}]
set hold_min 0
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $budget_in -clock clk $data_inputs
set_input_delay -min $hold_min -clock clk $data_inputs
set_output_delay -max $budget_out -clock clk [all_outputs]
set_output_delay -min $hold_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# DESIGN RULES
set_max_fanout 16 [current_design]
set_max_transition 250 [current_design]

# RESET
# rst_n is released through the reset synchronizer of the top, whose flops
# retime the release, so no path from the pin is timed.
set_false_path -from [get_ports rst_n]
