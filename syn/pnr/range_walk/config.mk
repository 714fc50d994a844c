export HEM_TARGET = range_walk
export DESIGN_NAME = hem_range_walk
export HEM_SDC = unit.sdc
# The 85,252 port bits need a die far larger than the cells do.
export CORE_UTILIZATION = 3
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
