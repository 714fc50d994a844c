# Equivalence of each unit netlist with its RTL, one unit at a time.
#   make eqcheck                      every unit of EQC_UNITS, then the table
#   make eqcheck EQC_UNITS=ecc_log    one unit
#
# Each unit gets a synthesis of its own with the inner stages that guide
# eqcheck, a word-level reference from gatesyn ref, and a job file. eqcheck
# refuses inputs in its working folder and paths through symbolic links, so it
# runs in the real path of the unit folder with its inputs in in/.

EQC_DIR = $(BUILD)/eqcheck
EQC_THREADS ?= 2
EQC_WALL_S ?= 1800
EQC_MEM_GB ?= 8

# Smaller units first, then the glue of the top (hem_top and hem_lane with
# every unit as a black box, as make synth builds it) and the largest units.
EQC_UNITS ?= reset_sync ecc_log vrf_counters cmd_queue $(addprefix level_stage_,$(SYNTH_STAGES)) \
  ring_engine host_regs vrf_map maint_seq scrub alloc sched top ovf_table range_walk \
  tree_engine

# Configuration of each unit, full unless named here. The largest units take
# the reduced one, which keeps their synthesis and check short.
EQC_REDUCED ?= ovf_table range_walk tree_engine
eqc_build = $(if $(filter $(1),$(EQC_REDUCED)),reduced,full)
eqc_module = $(if $(filter top,$(1)),$(TOP),$(call unit_module,$(1)))
eqc_params = $(addprefix CFG=,$(CFG_$(call eqc_build,$(1)))) $(call unit_params,$(1))
# The glue keeps the reset synchronizer as a black box too, and the
# synchronizer is proved alone (reset_sync). Inside the glue its second flop
# drives the clear of every glue register, and eqcheck finds that flop no
# partner of its own in the reference.
eqc_boxes = $(if $(filter top,$(1)),$(SYNTH_UNIT_MODULES) hem_reset_sync)
eqc_sdc = $(if $(filter top,$(1)),syn/synth.sdc,syn/unit.sdc)

# One flag per word
eqc_flags = $(foreach word,$(2),$(1) $(word))

EQC_SOURCES = $(shell grep -v '^[[:space:]]*\(//\|\#\|$$\)' $(RTL_LIST))
eqc_ref_cmd = gatesyn ref --top $(1) $(call eqc_flags,-G,$(2)) $(call eqc_flags,--lib,$(SYNTH_LIBS)) \
  $(call eqc_flags,--blackbox,$(MACROS) $(3)) $(if $(3),--boxes-by-parameters) \
  --findings $(4)/findings.txt --threads $(EQC_THREADS) -o $(4)/ref.v $(EQC_SOURCES)

# The job file. Registers are free, so merged and copied flip-flops pass, and
# every x of the reference must hold for any value (golden_x free).
define eqc_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(1)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(abspath $(lib))'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $(EQC_WALL_S)
budget_rss_gb: $(EQC_MEM_GB)
threads: $(EQC_THREADS)
report_json: 'report.json'
endef

define eqc_rule
$(EQC_DIR)/$(1)/in/netlist.v: SYNTH_SDC = $(call eqc_sdc,$(1))
$(EQC_DIR)/$(1)/in/netlist.v: $(SYNTH_INPUTS) $(call eqc_sdc,$(1))
	rm -rf $$(@D) && mkdir -p $$(@D) $(SYNTH_DIR)/liberty
	$$(call synth_limited,SYNTH_STAGES='$$(@D)/stages' $$(call synth_cmd,$(call eqc_module,$(1)),$(call eqc_params,$(1)),$$(MACROS),$$(RTL_LIST),$$(@D),$(call eqc_boxes,$(1))) 2>&1 | tee $$(@D)/synth.log > /dev/null) \
	  || { rm -f $$@; echo "error: synthesis of $(1) failed, see $$(@D)/synth.log"; exit 1; }
	test -s $$(@D)/stages/ladder.txt || { rm -f $$@; echo "error: $$(@D)/stages holds no stages"; exit 1; }

$(EQC_DIR)/$(1)/in/ref.v: $(EQC_DIR)/$(1)/in/netlist.v
	$$(call synth_limited,$(call eqc_ref_cmd,$(call eqc_module,$(1)),$(call eqc_params,$(1)),$(call eqc_boxes,$(1)),$$(@D)) > $$(@D)/ref.log 2>&1) \
	  || { rm -f $$@; echo "error: reference of $(1) failed, see $$(@D)/ref.log"; exit 1; }

$(EQC_DIR)/$(1)/result.txt: export EQC_JOB = $$(call eqc_job,$(call eqc_module,$(1)))
$(EQC_DIR)/$(1)/result.txt: $(EQC_DIR)/$(1)/in/ref.v tools/eqcheck.sh
	rm -f $$@
	printf '%s\n' "$$$$EQC_JOB" > $$(@D)/job.yaml
	tools/eqcheck.sh $$(@D) $(1) $(call eqc_build,$(1)) $(EQC_WALL_S) $(EQC_MEM_GB) > /dev/null
	cat $$@
endef
$(foreach unit,$(EQC_UNITS),$(eval $(call eqc_rule,$(unit))))

EQC_RESULTS = $(foreach unit,$(EQC_UNITS),$(EQC_DIR)/$(unit)/result.txt)

# A unit whose synthesis, reference or check did not finish has no result and
# is listed as not run. The target fails unless every unit is equivalent.
# eqcheck-table writes the table of what has run so far and starts nothing.
.PHONY: eqcheck eqcheck-table
eqcheck:
	mkdir -p $(EQC_DIR)
	-$(MAKE) --no-print-directory -k $(EQC_RESULTS)
	$(MAKE) --no-print-directory eqcheck-table

eqcheck-table:
	mkdir -p $(EQC_DIR)
	{ printf '%-16s %-8s %8s  %-16s %6s\n' unit config cells result 'time'; \
	  $(foreach unit,$(EQC_UNITS),if [ -s $(EQC_DIR)/$(unit)/result.txt ]; \
	    then cat $(EQC_DIR)/$(unit)/result.txt; \
	    else printf '%-16s %-8s %8s  %-16s %6s\n' $(unit) $(call eqc_build,$(unit)) - not-run -; fi;) \
	  } > $(EQC_DIR)/table.txt
	cat $(EQC_DIR)/table.txt
	! awk 'NR > 1 && $$4 != "equivalent" { print "error: " $$1 " is " $$4; bad = 1 } END { exit !bad }' \
	  $(EQC_DIR)/table.txt
