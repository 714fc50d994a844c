export HEM_TARGET = vrf_map
export DESIGN_NAME = hem_vrf_map
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
