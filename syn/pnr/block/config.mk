export HEM_TARGET = block
export DESIGN_NAME = hem_top
export HEM_SDC = block.sdc
HEM_NETLIST = $(HEM_BUILD)/synth/reduced/netlist.v
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
