# Layout with the stock OpenROAD-flow-scripts, one target at a time.
#   make pnr                     every target of PNR_TARGETS, then the table
#   make pnr-sched               one target
#   make pnr-table               the table of the targets laid out so far
#
# Each of them fails when a target has negative setup or hold slack at WC or
# BC, a routing violation or an unrouted net, or when a report or one of its
# figures is missing. A finished layout is judged again on every call
# without being run again.
#
# The block is laid out unit by unit: every unit of make synth at the full
# configuration, from the netlist of its make synth run, and the whole block
# at the proof configuration (block_proof), from a flat synthesis of its
# own, which also holds the glue of the top and the lanes. The block target,
# the whole block at the reduced configuration, is not part of make pnr: its
# flat netlist is past the memory limit at floorplan.
PNR_DIR = $(BUILD)/pnr
PNR_TARGETS ?= $(SYNTH_UNITS) block_proof
PNR_EXTRA_TARGETS ?= block
PNR_THREADS ?= 2

# RUN LIMITS
# A layout that passes the memory limit (resident memory of all its
# processes, in GB) or the time limit (seconds) fails. The flow runs at
# priority 10 however make was started.
PNR_MEM_GB ?= 8
PNR_TIME_S ?= 14400
pnr_limited = python3 syn/pnr/limit.py --mem-gb $(PNR_MEM_GB) --time-s $(PNR_TIME_S) --nice 10 -- \
  bash -o pipefail -c '$(subst ','\'',$(1))'

pnr_netlist = $(if $(filter block,$(1)),$(SYNTH_DIR)/reduced/netlist.v,$(if $(filter block_proof,$(1)),$(SYNTH_DIR)/proof/netlist.v,$(SYNTH_DIR)/units/$(1)/netlist.v))
pnr_sdc = syn/pnr/$(shell sed -n 's/^export HEM_SDC = //p' syn/pnr/$(1)/config.mk)
pnr_results = $(abspath $(PNR_DIR)/$(1))/results/asap7/$(1)/base
pnr_summary = $(PNR_DIR)/$(1)/reports/asap7/$(1)/base/6_summary.rpt
PNR_INPUTS = syn/pnr/common.mk syn/pnr/block.sdc syn/pnr/unit.sdc syn/pnr/reset_timing.tcl \
  syn/pnr/summary.tcl syn/pnr/paths.tcl syn/pnr/macro_grid.tcl syn/hem.sdc syn/unit.sdc tools/tools.mk

# REDUCED BLOCK
$(SYNTH_DIR)/reduced/netlist.v: SYNTH_SDC = syn/synth.sdc
$(SYNTH_DIR)/reduced/netlist.v: $(SYNTH_INPUTS) syn/hem.sdc syn/synth.sdc
	mkdir -p $(@D) $(SYNTH_DIR)/liberty
	$(call synth_limited,$(call synth_cmd,$(TOP),CFG=$(CFG_reduced),$(MACROS),$(RTL_LIST),$(@D)) 2>&1 | tee $(@D)/synth.log) \
	  || { rm -f $@; exit 1; }
	$(call synth_report,$(@D))

# PROOF-SIZE BLOCK
# The whole block at the proof configuration, synthesized flat like the
# reduced block. Its figures are not those of the product.
CFG_proof := hem_pkg::HEM_CFG_PROOF
$(SYNTH_DIR)/proof/netlist.v: SYNTH_SDC = syn/synth.sdc
$(SYNTH_DIR)/proof/netlist.v: $(SYNTH_INPUTS) syn/hem.sdc syn/synth.sdc
	mkdir -p $(@D) $(SYNTH_DIR)/liberty
	$(call synth_limited,$(call synth_cmd,$(TOP),CFG=$(CFG_proof),$(MACROS),$(RTL_LIST),$(@D)) 2>&1 | tee $(@D)/synth.log) \
	  || { rm -f $@; exit 1; }
	$(call synth_report,$(@D))

.PHONY: synth-proof
synth-proof: $(SYNTH_DIR)/proof/netlist.v

# LAYOUTS
# The flow reads the netlist and the constraints from its results folder,
# where they are placed before the call, so that it starts at floorplan.
define pnr_rule
$(call pnr_summary,$(1)): $(call pnr_netlist,$(1)) syn/pnr/$(1)/config.mk $(wildcard syn/pnr/$(1)/*.tcl) \
  $(PNR_INPUTS) $(call pnr_sdc,$(1)) $(wildcard syn/$(1).sdc)
	test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/$(1)
	mkdir -p $(call pnr_results,$(1))
	{ git rev-parse --short=10 HEAD; git status --porcelain -- rtl | grep -q . && echo modified || echo clean; } \
	  | paste -sd' ' > $(PNR_DIR)/$(1)/rtl_commit
	cp $(call pnr_netlist,$(1)) $(call pnr_results,$(1))/1_2_yosys.v
	cp $(call pnr_sdc,$(1)) $(call pnr_results,$(1))/1_2_yosys.sdc
	$$(call pnr_limited,$$(call pnr_cmd,$(abspath syn/pnr/$(1)/config.mk),$(abspath $(PNR_DIR)/$(1)),$(call pnr_results,$(1)),$(PNR_THREADS)) 2>&1 | tee $(PNR_DIR)/$(1)/flow.log)
	test -s $$@ || { echo "error: $$@ was not written"; exit 1; }

.PHONY: pnr-$(1)
pnr-$(1): $(call pnr_summary,$(1))
	python3 syn/pnr/table.py --work $(PNR_DIR) $(1)
endef
$(foreach target,$(sort $(PNR_TARGETS) $(PNR_EXTRA_TARGETS)),$(eval $(call pnr_rule,$(target))))

.PHONY: pnr pnr-table
.NOTPARALLEL: pnr
pnr: $(foreach target,$(PNR_TARGETS),$(call pnr_summary,$(target)))
	python3 syn/pnr/table.py --work $(PNR_DIR) --out $(PNR_DIR)/table.txt $(PNR_TARGETS)

pnr-table:
	python3 syn/pnr/table.py --work $(PNR_DIR) --out $(PNR_DIR)/table.txt $(PNR_TARGETS)
