export HEM_TARGET = tree_engine
export DESIGN_NAME = hem_tree_engine
export HEM_SDC = unit.sdc
TREE_ENGINE_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# FLOORPLAN
# The 78,661 port bits (69,536 of them the node words read back from the
# level stages) set the die, as for the scrubber, whose 85,121 bits needed
# 640 um with pins on M4 to M7 on all four sides. The cells fill about a
# quarter of the core.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_UTILIZATION =
export DIE_AREA = 0 0 620 620
export CORE_AREA = 2.16 2.16 617.84 617.84
include $(TREE_ENGINE_DIR)/../common.mk

# PINS
# The taps and wave outputs of each node bit are placed as one pin group.
# The constraints give every port its driver and load, so the ports get no
# buffers of their own, which would add a cell for each of the 78,661 bits.
export PRE_IO_PLACEMENT_TCL = $(TREE_ENGINE_DIR)/pin_groups.tcl
export DONT_BUFFER_PORTS = 1
