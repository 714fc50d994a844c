export HEM_TARGET = level_stage_6
export DESIGN_NAME = hem_level_stage
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
