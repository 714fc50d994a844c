export HEM_TARGET = ring_engine
export DESIGN_NAME = hem_ring_engine
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
