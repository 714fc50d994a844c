export HEM_TARGET = scrub
export DESIGN_NAME = hem_scrub
export HEM_SDC = unit.sdc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
