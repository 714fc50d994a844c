export HEM_TARGET = maint_seq
export DESIGN_NAME = hem_maint_seq
export HEM_SDC = maint_seq/unit.sdc

# FLOORPLAN
# The port bits, not the cells, set the die. Pins take two layers of each
# direction on all four sides (M4 and M6 across, M5 and M7 up), every track,
# which holds about 146 pins per micron of die side. A 440 um die then holds
# 64,000 pins, where pins on M4 and M5 alone need a die of 760 um.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_UTILIZATION =
export DIE_AREA = 0 0 440 440
export CORE_AREA = 2.16 2.16 437.84 437.84
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# HOLD
# After the clock tree, hold is repaired a second time with a larger cap on
# buffers, and the reset tree is timed as for every target.
export POST_CTS_TCL = $(HEM_ROOT)/syn/pnr/maint_seq/hold_repair.tcl
