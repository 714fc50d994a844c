export HEM_TARGET = vrf_counters
export DESIGN_NAME = hem_vrf_counters
export HEM_SDC = unit.sdc

# FLOORPLAN
# The 96 register-file macros hold 95% of the area and have all their 210
# signal pins on one short edge, on M4. With the common halo of 2 um they
# were packed into 4 um channels, where the router could not reach those
# pins. A core of 15% utilization and a halo of 10 um across the pin edges,
# set after the common settings, leave channels of 20 um between columns.
# The router still left 9,735 violations with them, 78% on M4 and half of
# them against the power nets, so the pins meet the power grid, not a
# narrow channel.
export CORE_UTILIZATION = 15
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
export MACRO_PLACE_HALO = 10 4
