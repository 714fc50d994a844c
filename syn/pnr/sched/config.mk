export HEM_TARGET = sched
export DESIGN_NAME = hem_sched
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
