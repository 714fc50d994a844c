export HEM_TARGET = level_stage_7
export DESIGN_NAME = hem_level_stage
export HEM_SDC = unit.sdc

# FLOORPLAN
# The macros set the die. The 2,121 macros (IPv4 leaves 39 by 39, IPv6
# leaves 24 by 25) stand in 152 columns of 14, in pairs that face a 4 um pin
# channel. Seven bands of 30 um for the standard cells run across the die,
# one above the bottom row and then one after every second row, so that
# every macro row touches a band and no macro pin is more than a macro
# height from one. The channels hold no rows.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 3426 2594
export CORE_AREA = 10.8 10.8 3415 2583
export MACRO_PLACEMENT_TCL = $(HEM_ROOT)/syn/pnr/macro_grid.tcl
export HEM_MACRO_ROWS = 14
export HEM_MACRO_GAP_X = 4
export HEM_MACRO_GAP_Y = 1.92
export HEM_MACRO_PAIRS = 1
export HEM_MACRO_BAND = 30
export HEM_MACRO_BANDS_AFTER = 0 2 4 6 8 10 12
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
