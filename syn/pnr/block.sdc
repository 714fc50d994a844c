source [file join $::env(HEM_ROOT) syn hem.sdc]

# RESET TREE
# The synchronized reset is one unbuffered net until placement buffers it,
# so its recovery and removal checks are left out until the clock tree is
# built (reset_timing.tcl).
set_false_path -to [all_registers -async_pins]
