source [file join $::env(HEM_ROOT) syn unit.sdc]

# RESET
# In the block the reset reaches a unit from the synchronizer of the top, so
# a unit's reset port carries the input budget like any other port. Its
# recovery and removal checks are left out until the clock tree is built
# (reset_timing.tcl).
unset_path_exceptions -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
