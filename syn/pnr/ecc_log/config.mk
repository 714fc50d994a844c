export HEM_TARGET = ecc_log
export DESIGN_NAME = hem_ecc_log
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
