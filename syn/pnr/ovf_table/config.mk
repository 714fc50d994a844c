export HEM_TARGET = ovf_table
export DESIGN_NAME = hem_ovf_table
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
