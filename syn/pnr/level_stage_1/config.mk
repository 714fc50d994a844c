export HEM_TARGET = level_stage_1
export DESIGN_NAME = hem_level_stage
export HEM_SDC = unit.sdc

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# HOLD
# Hold is repaired to 25 ps above zero here, because the routed wires of
# level stage 0 took 14 ps from an input path to pipe_q1 that the repair
# after global route had left 10 ps above zero at BC.
export HOLD_SLACK_MARGIN = 25
