# SIMULATION
# The test runner fills in the braces. The status file tells a design that did
# not build apart from a run that failed, because both exit with 1.
SIM_CMD = poppy sim -f {files} --top {top} --seed {seed} --status {status} --status-ended
SIM_STARTED = ^ran
export HEM_SIM_CMD = $(SIM_CMD)
export HEM_SIM_STARTED = $(SIM_STARTED)

# ELABORATION
# Arguments: top, parameter overrides (NAME=VALUE), macro modules kept as
# black boxes, sources. The chip rules refuse loops, several drivers and
# undriven signals, and drop the assertions.
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches \
  $(addprefix -G ,$(2)) $(addprefix --blackbox ,$(3)) $(4)

# SYNTHESIS
# Arguments: top, parameter overrides, macro modules, file list, output folder.
synth_cmd = SYNTH_TOP='$(1)' SYNTH_PARAMS='$(2)' SYNTH_MACROS='$(3)' SYNTH_LIST='$(4)' \
  SYNTH_OUT='$(5)' SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_SDC='$(SYNTH_SDC)' \
  SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(JOBS)' \
  gatesyn tools/synth.tcl

# Short report of a synthesis folder: the closing notes on cells and the
# layout estimate, then the script's reports. A log without them fails.
synth_report = grep -q '^== REPORT' $(1)/synth.log \
  || { echo "error: $(1)/synth.log holds no report"; exit 1; }; \
  { grep -h 'FLOW-04[0-6]' $(1)/synth.log; sed -n '/^== REPORT/,$$p' $(1)/synth.log; } > $(1)/report.txt; \
  sed -n '/^== worst slack per path group/,/^== twenty worst endpoints/p' $(1)/report.txt

# TOOLS
TOOLS = poppy gatesyn
TOOL_VERSIONS = poppy --version; gatesyn --version
