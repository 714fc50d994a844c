SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

include tools/tools.mk
include syn/units.mk
include syn/pnr/pnr.mk
include formal/formal.mk

BUILD := build
JOBS ?= $(shell nproc)

# DESIGN
RTL_LIST ?= rtl/hem.f
TOP ?= hem_top
# Simulation models of the SRAM macros. Synthesis keeps every module they
# declare as a black box.
MODELS ?= $(wildcard dv/models/*.sv dv/models/*.v)
# Checkers bound to the design in simulation only. They stay out of
# synthesis and of the lint of the synthesized build.
CHECKERS ?= rtl/update/hem_tree_engine_check.sv
MACROS = $(shell sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' $(MODELS) /dev/null)

# Shipped builds and their configuration
BUILDS ?= full reduced
CFG_full :=
CFG_reduced := hem_pkg::HEM_CFG_REDUCED

# Verilator takes no structure on -G, so the reduced build has a lint top
VLT_TOP_full = $(TOP)
VLT_TOP_reduced = hem_top_reduced
VLT_FILES_reduced = lint/hem_top_reduced.sv

# LINT
VERILATOR_LINT = verilator --lint-only --quiet -Wall lint/verilator.vlt
SLANG_LINT = slang -q -Wextra -Wconversion -Wunused -Werror -f lint/slang.args

LINT_RUNS := $(foreach build,$(BUILDS),$(foreach mode,sim synth,\
  lint-verilator-$(build)-$(mode) lint-slang-$(build)-$(mode)))
DEFINE_sim :=
DEFINE_synth := SYNTHESIS
FILES_sim = $(CHECKERS)
FILES_synth :=
VLT_WAIVERS_sim := lint/verilator_sim.vlt
VLT_WAIVERS_synth :=

.PHONY: all lint test test-long elab synth mutants coverage check-tools clean $(LINT_RUNS)

all: lint test elab

# TOOLS
check-tools:
	@missing=""; \
	for tool in verilator slang python3 g++ shuf sby yosys yosys-abc yices-smt2 bitwuzla $(TOOLS); do \
	  command -v $$tool >/dev/null || missing="$$missing $$tool"; \
	done; \
	if [ -n "$$missing" ]; then echo "error: not found:$$missing (see tools/README.rst)"; exit 1; fi; \
	verilator --version; slang --version; $(TOOL_VERSIONS)

lint: $(LINT_RUNS)

$(BUILD)/lint $(BUILD)/elab $(BUILD)/synth:
	mkdir -p $@

# Target names: lint-TOOL-BUILD-MODE
lint_build = $(word 3,$(subst -, ,$(1)))
lint_mode = $(word 4,$(subst -, ,$(1)))

$(filter lint-verilator-%,$(LINT_RUNS)): lint-verilator-%: | $(BUILD)/lint
	@echo "== $@"
	$(VERILATOR_LINT) $(VLT_WAIVERS_$(call lint_mode,$@)) \
	  --top-module $(VLT_TOP_$(call lint_build,$@)) \
	  $(addprefix +define+,$(DEFINE_$(call lint_mode,$@))) \
	  -f $(RTL_LIST) $(FILES_$(call lint_mode,$@)) $(MODELS) $(VLT_FILES_$(call lint_build,$@)) 2>&1 | tee $(BUILD)/lint/$@.log

$(filter lint-slang-%,$(LINT_RUNS)): lint-slang-%: | $(BUILD)/lint
	@echo "== $@"
	$(SLANG_LINT) --top $(TOP) \
	  $(addprefix -G CFG=,$(CFG_$(call lint_build,$@))) \
	  $(addprefix -D ,$(DEFINE_$(call lint_mode,$@))) \
	  -f $(RTL_LIST) $(FILES_$(call lint_mode,$@)) $(MODELS) 2>&1 | tee $(BUILD)/lint/$@.log

# TEST
# A Verilator build folder keeps only the model once it starts. KEEP_BUILDS=1
# keeps the objects too, so that a later run of an unchanged model skips
# its build.
KEEP_BUILDS ?=
KEEP_OPTION = $(if $(filter 1,$(KEEP_BUILDS)),--keep-builds)

test:
	python3 dv/run_tests.py --list dv/tests.list --other-list dv/tests_long.list \
	  --known dv/known_issues.list --out $(BUILD)/test --jobs $(JOBS) --results $(BUILD)/test/results.tsv \
	  --sim-cache $(BUILD)/test/sim-cache $(addprefix --build-jobs ,$(BUILD_JOBS)) \
	  $(addprefix --sim-threads ,$(SIM_THREADS)) $(addprefix --only ,$(TESTS)) $(addprefix --simulator ,$(SIMS)) $(COVERAGE_OPTION) \
	  $(KEEP_OPTION) 2>&1 | tee $(BUILD)/test/summary.log

$(BUILD)/test:
	mkdir -p $@
test: | $(BUILD)/test

# Tests of many million cycles, run by hand and not by CI.
test-long: | $(BUILD)/test-long
	python3 dv/run_tests.py --list dv/tests_long.list --other-list dv/tests.list \
	  --known dv/known_issues.list --out $(BUILD)/test-long --jobs $(JOBS) --results $(BUILD)/test-long/results.tsv \
	  $(addprefix --build-jobs ,$(BUILD_JOBS)) $(addprefix --sim-threads ,$(SIM_THREADS)) \
	  $(addprefix --only ,$(TESTS)) $(addprefix --simulator ,$(SIMS)) $(KEEP_OPTION) 2>&1 | tee $(BUILD)/test-long/summary.log

$(BUILD)/test-long:
	mkdir -p $@

# ELABORATION
ELAB_RUNS := $(addprefix elab-,$(BUILDS))
.PHONY: $(ELAB_RUNS)

elab: $(ELAB_RUNS)

$(ELAB_RUNS): elab-%: | $(BUILD)/elab
	@echo "== $@"
	$(call elab_cmd,$(TOP),$(addprefix CFG=,$(CFG_$*)),$(MACROS),-f $(RTL_LIST) $(MODELS)) \
	  2>&1 | tee $(BUILD)/elab/$*.log

# SYNTHESIS
# Full size at the slow corner. Not part of CI.
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_BUILD ?= full
SYNTH_SDC ?= syn/hem.sdc
SYNTH_LIBS ?= $(wildcard $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
  $(foreach macro,$(MACROS),$(wildcard $(PLATFORM_DIR)/lib/NLDM/$(macro).lib))
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The units, the top and the timing of the whole are in syn/units.mk.
synth: | $(BUILD)/synth

# EQUIVALENCE
# Each unit and the glue of the top, synthesized again with the stages that
# guide the equivalence checker. Not part of CI.
include tools/eqcheck.mk

# GATE-LEVEL SIMULATION
# A netlist of the reduced block with the kit's cell models and the macro
# models, running the short test of dv/gate. The run passes on exit 0 and a
# verdict line with no failed check. GATE_NETLIST may name several files, and
# GATE_NETLIST=joined takes the joined netlist below. GATE_RTL=1 runs the same
# test on the RTL, to check the testbench. Both runs are four-state with no
# random start, so every register and macro word starts at X, and the test
# fails unless every control output is known from the end of reset on. Not
# part of CI.
# GATE_SIZE=proof runs the proof-size variant of the test, by default on the
# routed netlist of make pnr-block_proof.
GATE_RTL ?=
GATE_SIZE ?= reduced
GATE_PROOF = $(filter proof,$(GATE_SIZE))
GATE_DIR = $(BUILD)/gate$(if $(GATE_PROOF),-proof)$(if $(GATE_RTL),-rtl)
GATE_NETLIST ?= $(if $(GATE_PROOF),$(call pnr_results,block_proof)/6_final.v,$(SYNTH_DIR)/reduced/netlist.v)
GATE_DEFINES = $(if $(GATE_PROOF),+define+TB_GATE_PROOF)
GATE_JOINED_DIR = $(BUILD)/gate-joined
GATE_JOINED = $(GATE_JOINED_DIR)/block/assembled.v
GATE_FILES = $(if $(filter joined,$(GATE_NETLIST)),$(GATE_JOINED),$(GATE_NETLIST))
GATE_CELLS ?= $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_DESIGN = $(if $(GATE_RTL),+define+TB_GATE_RTL $(shell grep -v '^[[:space:]]*\(//\|\#\|$$\)' $(RTL_LIST)) $(CHECKERS),\
  $(filter %/hem_pkg.sv,$(shell cat $(RTL_LIST))) $(GATE_CELLS) $(GATE_FILES))
GATE_SEED ?= 1
GATE_THREADS ?= 1

# JOINED NETLIST
# The flat synthesis of the reduced block is slow, so this netlist is built
# unit by unit: every unit alone at the reduced configuration, joined under
# the glue of the top as make synth joins the full-size netlists. A unit
# without a configuration parameter is the same at both sizes and gets none,
# because synthesis refuses a parameter that its top lacks. The units
# that the equivalence check takes at the reduced configuration reuse its
# netlists.
gate_unit_netlist = $(if $(filter $(1),$(EQC_REDUCED)),$(EQC_DIR)/$(1)/in/netlist.v,$(GATE_JOINED_DIR)/units/$(1)/netlist.v)
gate_rtl_files = $(shell grep -v '^[[:space:]]*\(//\|\#\|$$\)' $(RTL_LIST))
gate_unit_cfg = $(if $(shell grep -l 'hem_cfg_t *CFG' $(filter %/$(call unit_module,$(1)).sv,$(gate_rtl_files))),CFG=$(CFG_reduced))
gate_triples = $(foreach unit,$(SYNTH_UNITS),$(call unit_module,$(unit)) \
  $(or $(subst $(space),$(comma),$(call unit_params,$(unit))),-) $(call gate_unit_netlist,$(unit)))

define gate_unit_rule
$(GATE_JOINED_DIR)/units/$(1)/netlist.v: SYNTH_SDC = syn/unit.sdc
$(GATE_JOINED_DIR)/units/$(1)/netlist.v: $(SYNTH_INPUTS) syn/unit.sdc
	mkdir -p $$(@D) $(SYNTH_DIR)/liberty
	$$(call synth_limited,$$(call synth_cmd,$(call unit_module,$(1)),$(call gate_unit_cfg,$(1)) $(call unit_params,$(1)),$$(MACROS),$$(RTL_LIST),$$(@D)) 2>&1 | tee $$(@D)/synth.log > /dev/null) \
	  || { rm -f $$@; echo "error: synthesis of $(1) failed, see $$(@D)/synth.log"; exit 1; }
endef
$(foreach unit,$(filter-out $(EQC_REDUCED),$(SYNTH_UNITS)),$(eval $(call gate_unit_rule,$(unit))))

$(GATE_JOINED_DIR)/top/netlist.v $(GATE_JOINED_DIR)/block/assembled.v: SYNTH_SDC = syn/synth.sdc
$(GATE_JOINED_DIR)/top/netlist.v: $(SYNTH_INPUTS) syn/hem.sdc syn/synth.sdc
	mkdir -p $(@D) $(SYNTH_DIR)/liberty
	$(call synth_limited,$(call synth_cmd,$(TOP),CFG=$(CFG_reduced),$(MACROS),$(RTL_LIST),$(@D),$(SYNTH_UNIT_MODULES)) 2>&1 | tee $(@D)/synth.log > /dev/null) \
	  || { rm -f $@; echo "error: synthesis of the top failed, see $(@D)/synth.log"; exit 1; }

$(GATE_JOINED): $(GATE_JOINED_DIR)/top/netlist.v $(foreach unit,$(SYNTH_UNITS),$(call gate_unit_netlist,$(unit))) \
  tools/time.tcl syn/hem.sdc syn/synth.sdc
	mkdir -p $(@D)
	rm -f $@
	$(call synth_limited,$(call time_cmd,$(TOP),$(GATE_JOINED_DIR)/top/netlist.v,$(GATE_JOINED_DIR)/top/synth.log,$(gate_triples),$(SYNTH_UNIT_MODULES),$(@D)) 2>&1 | tee $(@D)/synth.log > /dev/null) \
	  || { rm -f $@; echo "error: the join failed, see $(@D)/synth.log"; exit 1; }
	test -s $@

.PHONY: gate-joined
gate-joined: $(GATE_JOINED)

.PHONY: gate-sim
gate-sim: $(if $(GATE_RTL),,$(GATE_FILES))
	mkdir -p $(GATE_DIR)
	printf '%s\n' $(GATE_DEFINES) $(GATE_DESIGN) $(MODELS) -f dv/gate/tb.f > $(GATE_DIR)/files.f
	$(call gate_sim_cmd,$(GATE_DIR)/files.f,tb_gate,$(GATE_SEED),$(GATE_DIR)/status.txt,$(GATE_THREADS)) \
	  > $(GATE_DIR)/sim.log 2>&1 || { tail -20 $(GATE_DIR)/sim.log; exit 1; }
	tail -5 $(GATE_DIR)/sim.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(GATE_DIR)/sim.log | tail -1 | \
	  awk '{ exit !($$1 > 0 && $$3 == 0) }' || { echo "error: no passing verdict in $(GATE_DIR)/sim.log"; exit 1; }

# MUTANTS
# Each fault is a deliberate test bug, applied to a copy of the tree. JOBS
# mutants run at once, each one simulator run. A killed row keeps its logs
# and verdicts only, unless KEEP_TREES=1.
KEEP_TREES ?=

mutants:
	python3 scripts/mutants/run.py --table scripts/mutants/mutants.tsv --out $(BUILD)/mutants \
	  --parallel $(JOBS) --results $(BUILD)/mutants/results.tsv $(addprefix --only ,$(MUTANTS)) \
	  $(if $(filter 1,$(KEEP_TREES)),--keep-trees)

# COVERAGE
# With COVERAGE=1, make test builds Verilator with line, branch and covergroup
# points and every Verilator run writes its data beside its log. make coverage
# merges the data of that run and reports it per unit, and fails when a run
# has no data, a unit is under 90% or a functional bin is unhit without a
# reason.
COVERAGE ?=
# COVERAGE_SEEDS=first runs every test at its first seed only, and the
# report then asks for that seed of every test.
COVERAGE_SEEDS ?= all
COVERAGE_OPTION = $(if $(filter 1,$(COVERAGE)),--coverage --coverage-seeds $(COVERAGE_SEEDS))
COVERAGE_TESTS ?= $(BUILD)/test

coverage: | $(BUILD)/coverage
	python3 scripts/coverage/report.py $(addprefix --run ,$(COVERAGE_TESTS)) --list dv/tests.list \
	  --seeds $(COVERAGE_SEEDS) \
	  --exclusions scripts/coverage/exclusions.tsv --waived-bins scripts/coverage/waived_bins.tsv \
	  --out $(BUILD)/coverage

$(BUILD)/coverage:
	mkdir -p $@

clean:
	rm -rf $(BUILD)/lint $(BUILD)/test $(BUILD)/test-long $(BUILD)/elab $(BUILD)/synth $(BUILD)/mutants \
	  $(BUILD)/coverage
