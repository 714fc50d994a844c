# Synthesis at the slow corner, unit by unit and then the whole block.
#   make synth                            every unit, the top, then the timing
#   make synth-unit UNIT=hem_ring_engine  one module alone

# The rules below are written out when this file is read, before the Makefile
# sets these two.
BUILD ?= build
RTL_LIST ?= rtl/hem.f
SYNTH_DIR = $(BUILD)/synth
SYNTH_THREADS ?= 2
SYNTH_EFFORT ?= medium

# RUN LIMITS
# One synthesis at a time, at low priority. A run that passes the memory
# limit (address space, in GB) or the time limit (seconds) fails.
SYNTH_MEM_GB ?= 8
SYNTH_TIME_S ?= 3600
synth_limited = ( ulimit -v $$(( $(SYNTH_MEM_GB) * 1024 * 1024 )); \
  exec nice -n 10 timeout $(SYNTH_TIME_S) bash -o pipefail -c '$(subst ','\'',$(1))' )

# UNITS
# Each unit is synthesized alone at the full configuration with the budget of
# syn/unit.sdc, or of syn/UNIT.sdc where a unit has a file of its own that
# starts from it. Names are level_stage_N for the level stage of stage N and
# the module without its prefix for the rest. The top keeps them as black
# boxes and builds the glue logic of hem_top and hem_lane. Lane ingress and
# result take the request and response types as parameters, which a black
# box in a netlist cannot carry, so the top run builds them too.
SYNTH_STAGES := 0 1 2 3 4 5 6 7
SYNTH_UNITS := $(addprefix level_stage_,$(SYNTH_STAGES)) vrf_counters \
  ecc_log cmd_queue vrf_map sched ring_engine host_regs alloc scrub maint_seq tree_engine \
  range_walk ovf_table
unit_module = $(if $(filter level_stage_%,$(1)),hem_level_stage,hem_$(1))
unit_params = $(if $(filter level_stage_%,$(1)),STAGE=$(patsubst level_stage_%,%,$(1)))
SYNTH_UNIT_MODULES = $(sort $(foreach unit,$(SYNTH_UNITS),$(call unit_module,$(unit))))

SYNTH_INPUTS = $(shell grep -v '^[[:space:]]*\(//\|\#\|$$\)' $(RTL_LIST)) $(RTL_LIST) \
  tools/synth.tcl tools/tools.mk syn/units.mk

unit_sdc = $(or $(wildcard syn/$(1).sdc),syn/unit.sdc)

define synth_unit_rule
$(SYNTH_DIR)/units/$(1)/netlist.v: SYNTH_SDC = $(call unit_sdc,$(1))
$(SYNTH_DIR)/units/$(1)/netlist.v: $(SYNTH_INPUTS) syn/unit.sdc $(call unit_sdc,$(1))
	mkdir -p $$(@D) $(SYNTH_DIR)/liberty
	$$(call synth_limited,$$(call synth_cmd,$(call unit_module,$(1)),$(addprefix CFG=,$(CFG_$(SYNTH_BUILD))) $(call unit_params,$(1)),$$(MACROS),$$(RTL_LIST),$$(@D)) 2>&1 | tee $$(@D)/synth.log) \
	  || { rm -f $$@; exit 1; }
	$$(call synth_report,$$(@D))
endef
$(foreach unit,$(SYNTH_UNITS),$(eval $(call synth_unit_rule,$(unit))))

SYNTH_UNIT_NETLISTS = $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/units/$(unit)/netlist.v)

# TOP
# The top and the joined block read syn/synth.sdc, which is syn/hem.sdc with
# the reset tree left to layout.
$(SYNTH_DIR)/top/netlist.v $(SYNTH_DIR)/block/synth.log: SYNTH_SDC = syn/synth.sdc
$(SYNTH_DIR)/top/netlist.v: $(SYNTH_INPUTS) syn/hem.sdc syn/synth.sdc
	mkdir -p $(@D) $(SYNTH_DIR)/liberty
	$(call synth_limited,$(call synth_cmd,$(TOP),$(addprefix CFG=,$(CFG_$(SYNTH_BUILD))),$(MACROS),$(RTL_LIST),$(@D),$(SYNTH_UNIT_MODULES)) 2>&1 | tee $(@D)/synth.log) \
	  || { rm -f $@; exit 1; }
	$(call synth_report,$(@D))

# WHOLE BLOCK
# The netlists of the top and of every unit are joined and timed together
# against the block's own constraints, so paths across unit borders are timed
# with real cells on both sides.
synth_triples = $(foreach unit,$(SYNTH_UNITS),$(call unit_module,$(unit)) \
  $(or $(subst $(space),$(comma),$(call unit_params,$(unit))),-) $(SYNTH_DIR)/units/$(unit)/netlist.v)
space := $(subst ,, )
comma := ,

$(SYNTH_DIR)/block/synth.log: $(SYNTH_UNIT_NETLISTS) $(SYNTH_DIR)/top/netlist.v tools/time.tcl \
  syn/hem.sdc syn/synth.sdc
	mkdir -p $(@D)
	$(call synth_limited,$(call time_cmd,$(TOP),$(SYNTH_DIR)/top/netlist.v,$(SYNTH_DIR)/top/synth.log,$(synth_triples),$(SYNTH_UNIT_MODULES),$(@D)) 2>&1 | tee $@.part) \
	  && mv $@.part $@

.PHONY: synth synth-unit

synth: $(SYNTH_DIR)/block/synth.log
	$(call synth_report,$(SYNTH_DIR)/block)
	{ echo "== worst slack per run"; \
	  $(foreach unit,$(SYNTH_UNITS),$(call synth_slack,$(SYNTH_DIR)/units/$(unit),$(unit));) \
	  $(call synth_slack,$(SYNTH_DIR)/top,top (glue, units as black boxes)); \
	  $(call synth_slack,$(SYNTH_DIR)/block,block (assembled netlists)); \
	  echo; cat $(SYNTH_DIR)/block/report.txt; } > $(SYNTH_DIR)/report.txt
	sed -n '/^== worst slack per run/,/^== twenty worst endpoints/p' $(SYNTH_DIR)/report.txt

# ONE UNIT
# UNIT_BUILD names a configuration of BUILDS. UNIT_PARAMS adds overrides
# (NAME=VALUE), UNIT_FILES adds sources that the design list does not hold
# yet, and UNIT_NAME tells apart runs of one unit under several settings.
UNIT ?=
UNIT_BUILD ?= full
UNIT_PARAMS ?=
UNIT_FILES ?=
UNIT_NAME ?= $(UNIT)
UNIT_OUT = $(BUILD)/units/$(UNIT_NAME)
UNIT_SDC ?= syn/unit.sdc

synth-unit: SYNTH_SDC = $(UNIT_SDC)
synth-unit:
	@if [ -z "$(UNIT)" ]; then echo "error: UNIT is not set"; exit 1; fi
	mkdir -p $(UNIT_OUT) $(SYNTH_DIR)/liberty
	grep -v '^[[:space:]]*\(//\|#\|$$\)' $(RTL_LIST) > $(UNIT_OUT)/files.f
	for file in $(UNIT_FILES); do \
	  grep -qxF "$$file" $(UNIT_OUT)/files.f || echo "$$file" >> $(UNIT_OUT)/files.f; \
	done
	$(call synth_limited,$(call synth_cmd,$(UNIT),$(addprefix CFG=,$(CFG_$(UNIT_BUILD))) $(UNIT_PARAMS),$(MACROS),$(UNIT_OUT)/files.f,$(UNIT_OUT)) 2>&1 | tee $(UNIT_OUT)/synth.log)
	$(call synth_report,$(UNIT_OUT))
