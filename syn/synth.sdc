source [file join [file dirname [info script]] hem.sdc]

# RESET TREE
# The synchronized reset reaches every register as one net that layout
# buffers, and the recovery and removal checks of the routed block cover it.
# Before placement it is an unbuffered net with hundreds of thousands of
# loads, so its arrival at the asynchronous pins is not timed here.
set_false_path -to [all_registers -async_pins]
