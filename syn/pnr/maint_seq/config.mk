export HEM_TARGET = maint_seq
export DESIGN_NAME = hem_maint_seq
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
