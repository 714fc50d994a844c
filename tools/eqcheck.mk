# Equivalence of each unit netlist with its RTL, one unit at a time.
#   make eqcheck                      every unit of EQC_UNITS, then the table
#   make eqcheck EQC_UNITS=ecc_log    one unit
#   make eqcheck EQC_UNITS=sched EQC_NETLIST=FILE
#                                     a netlist written elsewhere (a routed one)
#
# Each unit gets a synthesis of its own with the inner stages that guide
# eqcheck, a word-level reference from gatesyn ref, and a job file. eqcheck
# refuses inputs in its working folder and paths through symbolic links, so it
# runs in the real path of the unit folder with its inputs in in/.

EQC_DIR = $(BUILD)/eqcheck
EQC_THREADS ?= 2
EQC_WALL_S ?= 1800
EQC_MEM_GB ?= 6

# Smaller units first, then the glue of the top (hem_top and hem_lane with
# every unit as a black box, as make synth builds it) and the largest units.
EQC_ALL_UNITS := reset_sync ecc_log vrf_counters cmd_queue $(addprefix level_stage_,$(SYNTH_STAGES)) \
  ring_engine host_regs vrf_map maint_seq scrub alloc sched top ovf_table range_walk \
  tree_engine
EQC_UNITS ?= $(EQC_ALL_UNITS)

# SPLIT UNITS
# A unit that eqcheck cannot take whole is proved by parts: each submodule
# alone against its own netlist, then the unit's own logic (UNIT_glue) with
# those submodules as black boxes, as the top's glue is. The parts are not in
# EQC_ALL_UNITS and run when EQC_UNITS names them, for example
#   make eqcheck EQC_UNITS="$$(make -s eqcheck-parts EQC_SPLIT=range_walk)"
EQC_PARTS_range_walk := walk_path walk_resume walk_waves
EQC_PARTS_tree_engine := cmd_check leaf_edit split_plan merge_plan cmd_outcome internal_fix \
  pass_seq sibling_read walk_step decision pop_seq cascade probe_path write_set wave_issue \
  engine_ports
# A part that takes a type parameter can't be a black box of a netlist, so
# the glue builds it too (it is proved alone as well).
EQC_GLUE_KEEP_tree_engine := cmd_check walk_step decision probe_path
EQC_SPLIT_UNITS := range_walk tree_engine
EQC_PART_UNITS := $(foreach unit,$(EQC_SPLIT_UNITS),$(EQC_PARTS_$(unit)) $(unit)_glue)
EQC_SPLIT ?= $(EQC_SPLIT_UNITS)

# Configuration of each unit, full unless named here. The largest units take
# the reduced one, which keeps their synthesis and check short. The unit
# block is the whole block, flat, for a netlist given by EQC_NETLIST.
# The parts of a split unit take its configuration, and a part whose module
# has no configuration parameter gets none.
EQC_REDUCED ?= ovf_table range_walk tree_engine block $(EQC_PART_UNITS)
eqc_build = $(if $(filter $(1),$(EQC_REDUCED)),reduced,full)
eqc_glue = $(filter $(addsuffix _glue,$(EQC_SPLIT_UNITS)),$(1))
eqc_module = $(if $(filter top block,$(1)),$(TOP),$(if $(call eqc_glue,$(1)),hem_$(1:_glue=),$(call unit_module,$(1))))
eqc_has_cfg = $(shell grep -l 'hem_cfg_t *CFG' $(filter %/$(call eqc_module,$(1)).sv,$(EQC_SOURCES)))
eqc_params = $(if $(call eqc_has_cfg,$(1)),$(addprefix CFG=,$(CFG_$(or $(2),$(call eqc_build,$(1)))))) \
  $(call unit_params,$(1))
# The glue keeps the reset synchronizer as a black box too, and the
# synchronizer is proved alone (reset_sync). Inside the glue its second flop
# drives the clear of every glue register, and eqcheck finds that flop no
# partner of its own in the reference.
eqc_boxes = $(if $(filter top,$(1)),$(SYNTH_UNIT_MODULES) hem_reset_sync,$(if $(call eqc_glue,$(1)),$(addprefix \
  hem_,$(filter-out $(EQC_GLUE_KEEP_$(1:_glue=)),$(EQC_PARTS_$(1:_glue=))))))
eqc_sdc = $(if $(filter top block,$(1)),syn/synth.sdc,syn/unit.sdc)

# GIVEN NETLISTS
# EQC_NETLIST names a netlist of one unit of EQC_UNITS made elsewhere, such as
# a routed one. It is copied into build/eqcheck/UNIT-EQC_NETLIST_NAME/in and
# proved against the unit's reference. EQC_NETLIST_TOP names its top module
# when that is not the unit's module, and EQC_NETLIST_BUILD its configuration
# when that is not the unit's own (a routed unit is full size). Layout adds
# filler, tap and decap cells, which no library here describes, and the job
# drops exactly those instances by their cell names (ignored_cells).
# EQC_NETLIST_HINTS names a stages folder, such as that of the unit's own
# synthesis here, to copy in as hints, which eqcheck does not believe.
EQC_NETLIST ?=
EQC_NETLIST_NAME ?= routed
EQC_NETLIST_TOP ?=
EQC_NETLIST_BUILD ?=
EQC_NETLIST_HINTS ?=
EQC_LAYOUT_CELLS ?= ^(FILLER|FILLERxp5|TAPCELL|TAPCELL_WITH_FILLER|DECAPx[0-9]+)_ASAP7_75t_[RLS]L?$$
EQC_RUNS = $(if $(EQC_NETLIST),$(addsuffix -$(EQC_NETLIST_NAME),$(EQC_UNITS)),$(EQC_UNITS))

# RTL COMMIT
# The last commit that changed the design sources, with +changes when the
# worktree differs from it. It is written when the netlist is built.
eqc_rtl_commit = commit=$$(git log -1 --format=%h -- rtl); \
  if [ -n "$$(git status --porcelain -- rtl)" ]; then commit="$$commit+changes"; fi; \
  echo "$$commit" > $(1)/rtl_commit.txt

# One flag per word
eqc_flags = $(foreach word,$(2),$(1) $(word))

EQC_SOURCES = $(shell grep -v '^[[:space:]]*\(//\|\#\|$$\)' $(RTL_LIST))
eqc_ref_cmd = gatesyn ref --top $(1) $(call eqc_flags,-G,$(2)) $(call eqc_flags,--lib,$(SYNTH_LIBS)) \
  $(call eqc_flags,--blackbox,$(MACROS) $(3)) $(if $(3),--boxes-by-parameters) \
  --findings $(4)/findings.txt --threads $(EQC_THREADS) -o $(4)/ref.v $(EQC_SOURCES)

# The job file, with the top of the reference and of the netlist. Registers
# are free, so merged and copied flip-flops pass, and every x of the
# reference must hold for any value (golden_x free). The stages of a
# synthesis run are added as hints.
define eqc_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(2)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(abspath $(lib))'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
budget_wall_s: $(EQC_WALL_S)
budget_rss_gb: $(EQC_MEM_GB)
threads: $(EQC_THREADS)
report_json: 'report.json'
endef

define eqc_rule
$(EQC_DIR)/$(1)/in/netlist.v: SYNTH_SDC = $(call eqc_sdc,$(1))
$(EQC_DIR)/$(1)/in/netlist.v: $(SYNTH_INPUTS) $(call eqc_sdc,$(1))
	rm -rf $$(@D) && mkdir -p $$(@D) $(SYNTH_DIR)/liberty
	$$(call eqc_rtl_commit,$$(@D))
	$$(call synth_limited,SYNTH_STAGES='$$(@D)/stages' $$(call synth_cmd,$(call eqc_module,$(1)),$(call eqc_params,$(1)),$$(MACROS),$$(RTL_LIST),$$(@D),$(call eqc_boxes,$(1))) 2>&1 | tee $$(@D)/synth.log > /dev/null) \
	  || { rm -f $$@; echo "error: synthesis of $(1) failed, see $$(@D)/synth.log"; exit 1; }
	test -s $$(@D)/stages/ladder.txt || { rm -f $$@; echo "error: $$(@D)/stages holds no stages"; exit 1; }
	sed -n 's/^cells \([0-9][0-9]*\)$$$$/\1/p' $$(@D)/synth.log | head -1 > $$(@D)/cells.txt
endef

# A given netlist is copied with a note of where it came from. Its cells are
# counted without the layout cells, and the names of those go to the job.
define eqc_given_rule
$(EQC_DIR)/$(1)-$(EQC_NETLIST_NAME)/in/netlist.v: $(EQC_NETLIST) $(SYNTH_INPUTS)
	test -s '$(EQC_NETLIST)' || { echo "error: $(EQC_NETLIST) is missing or empty"; exit 1; }
	rm -rf $$(@D) && mkdir -p $$(@D)
	$$(call eqc_rtl_commit,$$(@D))
	cp '$(EQC_NETLIST)' $$@.part
	{ echo '$(abspath $(EQC_NETLIST))'; sha256sum < $$@.part; } > $$(@D)/source.txt
	awk '$$$$1 ~ /_ASAP7_75t_|^fake(ram|regfile)/ && $$$$2 !~ /^\(/ { print $$$$1 }' $$@.part \
	  | sort | uniq -c > $$(@D)/cell_kinds.txt
	awk '$$$$2 ~ /$$(EQC_LAYOUT_CELLS)/ { print $$$$2 }' $$(@D)/cell_kinds.txt > $$(@D)/layout_cells.txt
	awk '$$$$2 !~ /$$(EQC_LAYOUT_CELLS)/ { total += $$$$1 } END { print total + 0 }' $$(@D)/cell_kinds.txt > $$(@D)/cells.txt
	$(if $(EQC_NETLIST_HINTS),cp -r '$(EQC_NETLIST_HINTS)' $$(@D)/stages)
	mv $$@.part $$@
endef

$(foreach unit,$(EQC_UNITS),$(eval $(call eqc_rule,$(unit))))
$(if $(EQC_NETLIST),$(foreach unit,$(EQC_UNITS),$(eval $(call eqc_given_rule,$(unit)))))

# REFERENCE AND CHECK
# Arguments: run, unit, configuration.
define eqc_check_rule
$(EQC_DIR)/$(1)/in/ref.v: $(EQC_DIR)/$(1)/in/netlist.v
	$$(call synth_limited,$(call eqc_ref_cmd,$(call eqc_module,$(2)),$(call eqc_params,$(2),$(3)),$(call eqc_boxes,$(2)),$$(@D)) > $$(@D)/ref.log 2>&1) \
	  || { rm -f $$@; echo "error: reference of $(1) failed, see $$(@D)/ref.log"; exit 1; }

$(EQC_DIR)/$(1)/result.txt: export EQC_JOB = $$(call eqc_job,$(call eqc_module,$(2)),$(or $(if $(filter-out $(2),$(1)),$(EQC_NETLIST_TOP)),$(call eqc_module,$(2))))
$(EQC_DIR)/$(1)/result.txt: $(EQC_DIR)/$(1)/in/ref.v tools/eqcheck.sh
	rm -f $$@
	printf '%s\n' "$$$$EQC_JOB" > $$(@D)/job.yaml
	if [ -d $$(@D)/in/stages ]; then echo "hints: ['in/stages']" >> $$(@D)/job.yaml; fi
	if [ -s $$(@D)/in/layout_cells.txt ]; then \
	  echo "ignored_cells: [$$$$(paste -s -d, $$(@D)/in/layout_cells.txt | sed 's/,/, /g')]" >> $$(@D)/job.yaml; fi
	tools/eqcheck.sh $$(@D) $(1) $(3) $(EQC_WALL_S) $(EQC_MEM_GB) > /dev/null
	cat $$@
endef
$(foreach unit,$(EQC_UNITS),$(eval $(call eqc_check_rule,$(if $(EQC_NETLIST),$(unit)-$(EQC_NETLIST_NAME),$(unit)),$(unit),$(strip \
  $(if $(EQC_NETLIST),$(or $(EQC_NETLIST_BUILD),$(call eqc_build,$(unit))),$(call eqc_build,$(unit)))))))

EQC_RESULTS = $(foreach run,$(EQC_RUNS),$(EQC_DIR)/$(run)/result.txt)
EQC_ROW = printf '%-22s %-8s %8s  %-16s %6s  %s\n'

# What each check used, and for a run that is not equivalent the reason that
# eqcheck gives, from the report of every run folder.
define EQC_NOTES
import json, pathlib, sys
print(f"{'run':22} {'peak GB':>7} {'cpu s':>6} {'points':>15}  reason")
for report in sorted(pathlib.Path(sys.argv[1]).glob('*/report.json')):
    data = json.loads(report.read_text())
    used = data.get('resources') or {}
    points = data.get('comparison') or {}
    compared = f"{points.get('compare_points_compared', '-')}/{points.get('compare_points_comparable', '-')}"
    reason = '' if data.get('exit_code') == 0 else (data.get('why') or '; '.join(map(str, data.get('reasons') or [])))
    print(f"{report.parent.name:22} {used.get('peak_rss_mb', 0) / 1024:7.1f} {used.get('cpu_s', 0):6.0f} {compared:>15}  {reason}")
endef
export EQC_NOTES

# A run whose synthesis, reference or check did not finish has no result and
# is listed as not run. make eqcheck fails unless every run it was given is
# equivalent. eqcheck-table writes the table of every unit and every given
# netlist checked so far, starts nothing, and fails unless all are equivalent.
.PHONY: eqcheck eqcheck-table eqcheck-parts
eqcheck-parts:
	@echo $(foreach unit,$(EQC_SPLIT),$(EQC_PARTS_$(unit)) $(unit)_glue)

eqcheck:
	mkdir -p $(EQC_DIR)
	$(if $(and $(EQC_NETLIST),$(word 2,$(EQC_UNITS))),@echo "error: EQC_NETLIST takes exactly one unit"; exit 1)
	-$(MAKE) --no-print-directory -k $(EQC_RESULTS)
	-$(MAKE) --no-print-directory eqcheck-table
	@bad=0; for run in $(EQC_RUNS); do \
	  word=$$(awk '{ print $$4 }' $(EQC_DIR)/$$run/result.txt 2>/dev/null); \
	  if [ "$$word" != equivalent ]; then echo "error: $$run is $${word:-not-run}"; bad=1; fi; \
	done; exit $$bad

eqcheck-table:
	mkdir -p $(EQC_DIR)
	{ $(EQC_ROW) unit config cells result 'time' rtl; \
	  $(foreach unit,$(EQC_ALL_UNITS),if [ -s $(EQC_DIR)/$(unit)/result.txt ]; \
	    then cat $(EQC_DIR)/$(unit)/result.txt; \
	    else $(EQC_ROW) $(unit) $(call eqc_build,$(unit)) - not-run - -; fi;) \
	  for result in $(EQC_DIR)/*/result.txt; do \
	    case " $(EQC_ALL_UNITS) " in *" $$(basename $$(dirname $$result)) "*) ;; *) cat $$result ;; esac; \
	  done; \
	} > $(EQC_DIR)/table.txt
	cat $(EQC_DIR)/table.txt
	python3 -c "$$EQC_NOTES" $(EQC_DIR) > $(EQC_DIR)/notes.txt
	cat $(EQC_DIR)/notes.txt
	! awk 'NR > 1 && $$4 != "equivalent" { print "error: " $$1 " is " $$4; bad = 1 } END { exit !bad }' \
	  $(EQC_DIR)/table.txt
