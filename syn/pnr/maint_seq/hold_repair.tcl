source [file join $::env(HEM_ROOT) syn pnr reset_timing.tcl]

# HOLD REPAIR AGAIN
# The stock repair after the clock tree stops at its cap on inserted buffers
# with a few outputs still short at BC. What it leaves is repaired once more
# with room for more buffers, and reaching that cap is a warning, as it is in
# the stock step.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 \
  -warn_on_max_buffer_count -verbose
detailed_placement
check_placement -verbose
