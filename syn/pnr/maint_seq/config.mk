export HEM_TARGET = maint_seq
export DESIGN_NAME = hem_maint_seq
export HEM_SDC = unit.sdc
# The 50,683 port bits need a die far larger than the cells do.
export CORE_UTILIZATION = 3
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
