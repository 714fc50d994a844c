export HEM_TARGET = scrub
export DESIGN_NAME = hem_scrub
export HEM_SDC = unit.sdc
SCRUB_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# FLOORPLAN
# The 85,121 port bits (the taps of every memory) set the die. At about 146
# pins per micron of side on M4 to M7, as for the sequencer, they need a die
# of 590 um, and a die of 600 um left pin clashes at two places on its edge.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_UTILIZATION =
export DIE_AREA = 0 0 640 640
export CORE_AREA = 2.16 2.16 637.84 637.84
include $(SCRUB_DIR)/../common.mk

# PINS AND HOLD
# The taps of both lanes and the output of each word bit are placed as one
# pin group, and the control ports in the middle of the bottom edge. After
# the clock tree the lane registers are padded for hold in front of their D
# pins, and the reset tree is timed as for every target.
export PRE_IO_PLACEMENT_TCL = $(SCRUB_DIR)/pin_groups.tcl
export POST_CTS_TCL = $(SCRUB_DIR)/hold_pad.tcl
