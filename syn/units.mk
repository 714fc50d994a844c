# Synthesis of one unit at the slow corner:
#   make synth-unit UNIT=hem_ring_engine

# UNIT_BUILD names a configuration of BUILDS. UNIT_PARAMS adds overrides
# (NAME=VALUE), UNIT_FILES adds sources that the design list does not hold
# yet, and UNIT_NAME tells apart runs of one unit under several settings.
UNIT ?=
UNIT_BUILD ?= full
UNIT_PARAMS ?=
UNIT_FILES ?=
UNIT_NAME ?= $(UNIT)
UNIT_OUT = $(BUILD)/units/$(UNIT_NAME)

.PHONY: synth-unit

synth-unit:
	@if [ -z "$(UNIT)" ]; then echo "error: UNIT is not set"; exit 1; fi
	mkdir -p $(UNIT_OUT)
	grep -v '^[[:space:]]*\(//\|#\|$$\)' $(RTL_LIST) > $(UNIT_OUT)/files.f
	for file in $(UNIT_FILES); do \
	  grep -qxF "$$file" $(UNIT_OUT)/files.f || echo "$$file" >> $(UNIT_OUT)/files.f; \
	done
	$(call synth_cmd,$(UNIT),$(addprefix CFG=,$(CFG_$(UNIT_BUILD))) $(UNIT_PARAMS),$(MACROS),$(UNIT_OUT)/files.f,$(UNIT_OUT)) \
	  2>&1 | tee $(UNIT_OUT)/synth.log
	$(call synth_report,$(UNIT_OUT))
