# CLOCK
# ASAP7 libraries count time in picoseconds: 3000 ps is 333 MHz.
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# Every port is registered on both sides of the boundary, so the neighbour
# takes 30% of the cycle at most. The minimum delays are zero: an output must
# hold until the clock edge and an input may change at the edge, which is
# what the block's own outputs give a neighbour.
set port_max [expr {0.30 * $clock_period}]
set port_min 0
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock clk $data_inputs
set_input_delay -min $port_min -clock clk $data_inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# DESIGN RULES
set_max_fanout 16 [current_design]
set_max_transition 250 [current_design]

# RESET
# rst_n is asynchronous to clk. It clears the flops at once and is released
# through the reset synchronizer, whose own flops retime the release, so no
# path from the pin is timed.
set_false_path -from [get_ports rst_n]
