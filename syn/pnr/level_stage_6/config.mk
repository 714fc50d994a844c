export HEM_TARGET = level_stage_6
export DESIGN_NAME = hem_level_stage
export HEM_SDC = unit.sdc

# FLOORPLAN
# The macros set the die. The 518 macros (IPv4 7 by 46, IPv6 7 by 28) fill
# 74 columns of 7, one memory column each. Each column has an 8 um channel on
# its pin side, and the standard cells sit in the channels.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 2129 1209
export CORE_AREA = 10.8 10.8 2118 1198
export MACRO_PLACEMENT_TCL = $(HEM_ROOT)/syn/pnr/macro_grid.tcl
export HEM_MACRO_ROWS = 7
export HEM_MACRO_GAP_X = 8
export HEM_MACRO_GAP_Y = 1.92
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
