export HEM_TARGET = range_walk
export DESIGN_NAME = hem_range_walk
export HEM_SDC = unit.sdc
WALK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# FLOORPLAN
# The port bits set the die, as for the scrubber. The taps of each lane take
# two edges at about 25 pins per micron, and the other ports the room left.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_UTILIZATION =
export DIE_AREA = 0 0 620 620
export CORE_AREA = 2.16 2.16 617.84 617.84
include $(WALK_DIR)/../common.mk

# PINS AND HOLD
# The taps of each captured bit are placed as one pin group, each lane on two
# edges with its select fields at their corner. After the clock tree the
# capture registers are padded for hold in front of their D pins before the
# timing repair, which therefore runs in the hook, and the reset tree is
# timed as for every target.
export PRE_IO_PLACEMENT_TCL = $(WALK_DIR)/pin_groups.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(WALK_DIR)/hold_pad.tcl
