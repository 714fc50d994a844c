export HEM_TARGET = level_stage_6
export DESIGN_NAME = hem_level_stage
export HEM_SDC = unit.sdc

# FLOORPLAN
# The macros set the die. The 518 macros (IPv4 7 by 46, IPv6 7 by 28) stand
# in 65 columns of 8, in pairs that face a 4 um pin channel, with 4 rows
# below and 4 above a 60 um band that holds the standard cells. The channels
# hold no rows, so no cell is placed between the macros.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1481 1433
export CORE_AREA = 10.8 10.8 1470 1422
export MACRO_PLACEMENT_TCL = $(HEM_ROOT)/syn/pnr/macro_grid.tcl
export HEM_MACRO_ROWS = 8
export HEM_MACRO_GAP_X = 4
export HEM_MACRO_GAP_Y = 1.92
export HEM_MACRO_PAIRS = 1
export HEM_MACRO_BAND = 60
export HEM_MACRO_BANDS_AFTER = 3
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
