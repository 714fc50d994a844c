source [file join $::env(HEM_ROOT) syn pnr unit.sdc]

# The pass-through ports of the sequencer, referred to the same clock pin.
set port_reference [list -reference_pin $reference_pin]
source [file join $::env(HEM_ROOT) syn maint_seq.sdc]
