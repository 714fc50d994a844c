export HEM_TARGET = alloc
export DESIGN_NAME = hem_alloc
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
