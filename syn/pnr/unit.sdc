source [file join $::env(HEM_ROOT) syn unit.sdc]

# PORTS AFTER THE CLOCK TREE
# The I/O delays are referred to the clock at one flip-flop's clock pin. From
# clock-tree synthesis on, the ports then follow the insertion delay at each
# corner, as the registers of the neighbouring units do in the block, whose
# tree is balanced over every unit. Before the tree is built the pin sees the
# ideal clock, so the budget of syn/unit.sdc is unchanged. A macro's clock pin
# is not used because its tree branch is balanced apart.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match fake* [get_property [get_property $pin instance] ref_name]]} {
    lappend clock_pins [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort $clock_pins] 0]]

unset_input_delay -clock [get_clocks clk] $data_inputs
unset_output_delay -clock [get_clocks clk] [all_outputs]
set_input_delay -max $budget_in -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $hold_min -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $budget_out -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $hold_min -clock clk -reference_pin $reference_pin [all_outputs]

# RESET
# In the block the reset reaches a unit from the synchronizer of the top, so
# a unit's reset port carries the input budget like any other port. Its
# recovery and removal checks are left out until the clock tree is built
# (reset_timing.tcl).
unset_path_exceptions -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
