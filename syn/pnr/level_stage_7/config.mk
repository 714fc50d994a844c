export HEM_TARGET = level_stage_7
export DESIGN_NAME = hem_level_stage
export HEM_SDC = unit.sdc

# FLOORPLAN
# The macros set the die. The 2,121 macros (IPv4 leaves 39 by 39, IPv6
# leaves 24 by 25) stand in 152 columns of 14, in pairs that face a 4 um pin
# channel, with 7 rows below and 7 above a 60 um band that holds the
# standard cells. The channels hold no rows, so no cell is placed between
# the macros.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 3426 2444
export CORE_AREA = 10.8 10.8 3415 2433
export MACRO_PLACEMENT_TCL = $(HEM_ROOT)/syn/pnr/macro_grid.tcl
export HEM_MACRO_ROWS = 14
export HEM_MACRO_GAP_X = 4
export HEM_MACRO_GAP_Y = 1.92
export HEM_MACRO_PAIRS = 1
export HEM_MACRO_BAND = 60
export HEM_MACRO_BANK_ROWS = 7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
