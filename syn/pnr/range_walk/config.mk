export HEM_TARGET = range_walk
export DESIGN_NAME = hem_range_walk
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
