# Layout of the reduced build in ASAP7 with OpenROAD-flow-scripts, started as
#   make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=<repository>/syn/config.mk
HEM_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME = hem_top
export DESIGN_NICKNAME = hem

# SOURCES
export VERILOG_FILES = $(addprefix $(HEM_ROOT)/,$(shell grep -v '^\s*\(//\|#\|$$\)' $(HEM_ROOT)/rtl/hem.f))
export VERILOG_DEFINES = -D SYNTHESIS
export VERILOG_TOP_PARAMS = CFG hem_pkg::HEM_CFG_REDUCED
export SDC_FILE = $(HEM_ROOT)/syn/hem.sdc
export SYNTH_HIERARCHICAL = 1

# MACROS
# The RAM wrappers instantiate the macros that have a simulation model.
HEM_MACROS := $(basename $(notdir $(wildcard $(HEM_ROOT)/dv/models/fake*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(HEM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HEM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNERS = WC BC
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100
