# The proof-size block has the ports, clock and reset of the product, so it
# takes the constraints of the reduced block unchanged.
source [file join $::env(HEM_ROOT) syn pnr block.sdc]
