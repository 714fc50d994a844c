export HEM_TARGET = cmd_queue
export DESIGN_NAME = hem_cmd_queue
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
