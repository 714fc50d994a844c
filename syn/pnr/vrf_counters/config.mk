export HEM_TARGET = vrf_counters
export DESIGN_NAME = hem_vrf_counters
export HEM_SDC = unit.sdc

# FLOORPLAN
# The 96 macros hold 95% of the area and have their 210 signal pins on the
# left edge, on M4. They stand in 12 columns of 8 (macro_pairs.tcl), in six
# pairs that face a channel of 26.5 um, with a margin of 10.8 um to the core
# edge. The pair pitch of 43.2 um and the margin are multiples of the 5.4 um
# pitch of the M5 straps, which then run at least 1.8 um from every pin
# edge. The channels hold rows, so the read muxes sit beside their pins.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 285.12 308.34
export CORE_AREA = 2.16 2.16 282.96 306.18
export MACRO_PLACEMENT_TCL = $(HEM_ROOT)/syn/pnr/vrf_counters/macro_pairs.tcl
export HEM_MACRO_ROWS = 8
export HEM_MACRO_MARGIN = 10.8
export HEM_MACRO_CHANNEL = 26.48
export HEM_MACRO_PAIR_PITCH = 43.2
export HEM_MACRO_GAP_Y = 1.92
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
