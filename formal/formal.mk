# FORMAL
# SymbiYosys proofs at the proof size. Each run stops after FORMAL_TIMEOUT
# seconds, and every process of a run is held to FORMAL_MEMORY kilobytes of
# virtual memory, unless a larger limit is given for it below. A run that is
# cut off, undecided or failed fails the target.
BUILD ?= build
FORMAL_OUT := $(BUILD)/formal
FORMAL_TIMEOUT ?= 300
FORMAL_MEMORY ?= 4000000
FORMAL_RUNS := vrf_map-refusal vrf_map-cover alloc-induct alloc-cover sched-bound sched-gap \
  lane-order lane-cover defer-return defer-cover wave-induct wave-cover

# The wave harness holds two lanes and the sequencer, and the allocator's
# induction needs long solver calls.
FORMAL_TIMEOUT_wave-induct ?= 1800
FORMAL_TIMEOUT_wave-cover ?= 2400
FORMAL_TIMEOUT_alloc-induct ?= 1200

# The scheduler's inductions take about 100 s of processor time, but beside
# the simulations of the CI command they took up to three times that on the
# clock.
FORMAL_TIMEOUT_sched-bound ?= 900
FORMAL_TIMEOUT_sched-gap ?= 900

# Runs kept out of the target, each with the reason in the known issues.
FORMAL_OPEN := e2e-bmc

# The end-to-end model holds every unit between the grant port and the
# lanes, and its bounded run goes 120 cycles deep.
FORMAL_TIMEOUT_e2e-bmc ?= 9000
FORMAL_MEMORY_e2e-bmc ?= 6000000

.PHONY: formal $(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_OPEN))

formal: $(addprefix formal-,$(FORMAL_RUNS))
	@echo "== formal: $(words $(FORMAL_RUNS)) proofs passed"

# Target names: formal-FILE-TASK
$(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_OPEN)): formal-%:
	@mkdir -p $(FORMAL_OUT)
	@echo "== $@"
	@ulimit -v $(or $(FORMAL_MEMORY_$*),$(FORMAL_MEMORY)); TMPDIR=/tmp timeout $(or $(FORMAL_TIMEOUT_$*),$(FORMAL_TIMEOUT)) \
	  sby -f -d $(FORMAL_OUT)/$* formal/$(word 1,$(subst -, ,$*)).sby \
	  $(word 2,$(subst -, ,$*)) > $(FORMAL_OUT)/$*.log 2>&1; \
	  status=$$?; grep -h "summary:\|DONE" $(FORMAL_OUT)/$*.log; \
	  if [ $$status -ne 0 ]; then echo "error: $@ did not pass (exit $$status)"; exit 1; fi
