export HEM_TARGET = level_stage_3
export DESIGN_NAME = hem_level_stage
export HEM_SDC = unit.sdc

# FLOORPLAN
# The macros take half the core, where the stock 40% spreads them further
# and lengthens the write data's way from the ports to the macros.
export CORE_UTILIZATION = 50

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# HOLD
# Hold is repaired to 25 ps above zero here, because the routed wires of
# level stage 0 took 14 ps from an input path to pipe_q1 that the repair
# after global route had left 10 ps above zero at BC.
export HOLD_SLACK_MARGIN = 25
