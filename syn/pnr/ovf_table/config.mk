export HEM_TARGET = ovf_table
export DESIGN_NAME = hem_ovf_table
export HEM_SDC = unit.sdc

# PINS
# The ports sit on two layers in each direction, as for the scrubber. With
# every pin on M4 and M5 alone, the routes out of the dense pin rows at the
# left edge left 1,182 spacing violations on M4.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
