export HEM_TARGET = vrf_counters
export DESIGN_NAME = hem_vrf_counters
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
