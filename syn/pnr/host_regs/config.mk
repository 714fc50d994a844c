export HEM_TARGET = host_regs
export DESIGN_NAME = hem_host_regs
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
