export HEM_TARGET = block_proof
export DESIGN_NAME = hem_top
export HEM_SDC = block_proof/block.sdc
HEM_NETLIST = $(HEM_BUILD)/synth/proof/netlist.v
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
