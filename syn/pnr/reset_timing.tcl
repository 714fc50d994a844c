# RESET TREE
# Placement has buffered the reset net and the clock is propagated from here
# on, so the recovery and removal checks of every asynchronous pin are timed
# for the rest of the flow.
unset_path_exceptions -to [all_registers -async_pins]
report_check_types -recovery -removal
