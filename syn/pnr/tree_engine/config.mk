export HEM_TARGET = tree_engine
export DESIGN_NAME = hem_tree_engine
export HEM_SDC = unit.sdc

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
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
