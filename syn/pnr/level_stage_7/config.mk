export HEM_TARGET = level_stage_7
export DESIGN_NAME = hem_level_stage
export HEM_SDC = unit.sdc

# FLOORPLAN
# The macros set the die. The 2,121 macros (IPv4 leaves 39 by 39, IPv6
# leaves 24 by 25) fill 164 columns of 13. Each column has an 8 um channel on
# its pin side, and the standard cells sit in the channels.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 4682 2222
export CORE_AREA = 10.8 10.8 4671 2211
export MACRO_PLACEMENT_TCL = $(HEM_ROOT)/syn/pnr/macro_grid.tcl
export HEM_MACRO_ROWS = 13
export HEM_MACRO_GAP_X = 8
export HEM_MACRO_GAP_Y = 1.92
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
