# FORMAL
# SymbiYosys proofs at the proof size. Each run stops after FORMAL_TIMEOUT
# seconds, and a run that is cut off, undecided or failed fails the target.
BUILD ?= build
FORMAL_OUT := $(BUILD)/formal
FORMAL_TIMEOUT ?= 300
FORMAL_RUNS := vrf_map-refusal vrf_map-cover alloc-bmc alloc-cover sched-bound sched-gap \
  lane-order lane-cover defer-return defer-cover

.PHONY: formal $(addprefix formal-,$(FORMAL_RUNS))

formal: $(addprefix formal-,$(FORMAL_RUNS))
	@echo "== formal: $(words $(FORMAL_RUNS)) proofs passed"

# Target names: formal-FILE-TASK
$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@mkdir -p $(FORMAL_OUT)
	@echo "== $@"
	@timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_OUT)/$* formal/$(word 1,$(subst -, ,$*)).sby \
	  $(word 2,$(subst -, ,$*)) > $(FORMAL_OUT)/$*.log 2>&1; \
	  status=$$?; grep -h "summary:\|DONE" $(FORMAL_OUT)/$*.log; \
	  if [ $$status -ne 0 ]; then echo "error: $@ did not pass (exit $$status)"; exit 1; fi
