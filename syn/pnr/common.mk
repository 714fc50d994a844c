# Layout settings of every target in ASAP7 with OpenROAD-flow-scripts. A
# target's own config.mk sets HEM_TARGET, DESIGN_NAME and HEM_SDC first and
# then includes this file. HEM_BUILD is the build folder of the repository.
HEM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HEM_BUILD ?= $(HEM_ROOT)/build

export PLATFORM = asap7
export DESIGN_NICKNAME = $(HEM_TARGET)
export HEM_ROOT

# NETLIST
# The netlist comes from our own synthesis, so the flow starts at
# floorplan.
HEM_NETLIST ?= $(HEM_BUILD)/synth/units/$(HEM_TARGET)/netlist.v
export SYNTH_NETLIST_FILES = $(HEM_NETLIST)
export SDC_FILE = $(HEM_ROOT)/syn/pnr/$(HEM_SDC)
export VERILOG_FILES =

# MACROS
# Every macro that the RAM wrappers can instantiate. Only those in the
# netlist are placed. The fake macros have no layout, so their GDS is empty.
HEM_MACROS := $(sort $(shell sed -n 's/^[[:space:]]*\(fake[A-Za-z0-9_]*\)[[:space:]]\+u_macro.*/\1/p' \
  $(HEM_ROOT)/rtl/common/hem_ram_sp.sv $(HEM_ROOT)/rtl/common/hem_ram_1r1w.sv))
export ADDITIONAL_LEFS = $(foreach macro,$(HEM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HEM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# Setup and hold are judged and repaired at WC (SS) and BC (FF). Hold is
# repaired to 10 ps above zero because the repair sees the parasitics of the
# global route, and the detailed router's wires took 1.1 ps from a repaired
# path of the proof-size block.
export CORNERS = WC BC
export HOLD_SLACK_MARGIN = 10
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The units carry thousands of ports, so pins may take every track of the
# pin layers, where the stock flow leaves every second one free.
export CORE_UTILIZATION ?= 40
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# HOOKS
# The reset tree is timed from clock-tree synthesis on. The summary report
# gives the figures of the table at their own corners.
export POST_CTS_TCL = $(HEM_ROOT)/syn/pnr/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(HEM_ROOT)/syn/pnr/summary.tcl
