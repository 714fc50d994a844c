export HEM_TARGET = tree_engine
export DESIGN_NAME = hem_tree_engine
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
