# SIMULATION
# The test runner fills in the braces. The status file tells a design that did
# not build apart from a run that failed, because both exit with 1.
# The simulator takes every processor by default. Runs that start together
# then share them badly, so the runner gives each run its own thread count
# ({threads}, one unless set), which also caps the threads that load or
# compile its design.
SIM_CMD = poppy sim -f {files} --top {top} --seed {seed} --status {status} --status-ended \
  --threads {threads} --build-threads {threads}
SIM_STARTED = ^ran
# With a cache folder, a run whose sources and compile options match an earlier
# run's takes its compiled design from there (make test gives build/test/sim-cache).
SIM_CACHE = --cache {cache}
export HEM_SIM_CMD = $(SIM_CMD)
export HEM_SIM_CACHE = $(SIM_CACHE)
export HEM_SIM_STARTED = $(SIM_STARTED)
# A failed assertion or $error, $fatal of a testbench, as the log shows it.
SIM_FAILED = ^(ERROR|FATAL): [^ ]+\.s?vh?:[0-9]+:
export HEM_SIM_FAILED = $(SIM_FAILED)

# GATE-LEVEL SIMULATION
# A netlist with the kit's cell models, without their delays and timing
# checks. The cell models set a time scale of their own, so the testbench gets
# the same one. Arguments: file list, top, seed, status file, threads.
gate_sim_cmd = poppy sim -f $(1) --top $(2) --seed $(3) -nospecify --timescale 1ns/10ps \
  --threads $(5) --build-threads $(5) --status $(4) --status-ended

# ELABORATION
# Arguments: top, parameter overrides (NAME=VALUE), macro modules kept as
# black boxes, sources. The chip rules refuse loops, several drivers and
# undriven signals, and drop the assertions.
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches \
  $(addprefix -G ,$(2)) $(addprefix --blackbox ,$(3)) $(4)

# SYNTHESIS
# Parsed Liberty files are kept between the runs of one build folder.
export GATESYN_CACHE = $(abspath $(BUILD))/synth/liberty

# Arguments: top, parameter overrides, macro modules, file list, output folder,
# and the units kept as black boxes.
synth_cmd = SYNTH_TOP='$(1)' SYNTH_PARAMS='$(2)' SYNTH_MACROS='$(3)' SYNTH_LIST='$(4)' \
  SYNTH_OUT='$(5)' SYNTH_BOXES='$(6)' SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_SDC='$(SYNTH_SDC)' \
  SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_EFFORT='$(SYNTH_EFFORT)' \
  gatesyn tools/synth.tcl

# Timing of the assembled netlists. Arguments: top, top netlist, log of the top
# run, unit triples (module, overrides joined by commas or -, netlist), unit
# modules, output folder.
time_cmd = SYNTH_TOP='$(1)' SYNTH_TOP_NETLIST='$(2)' SYNTH_TOP_LOG='$(3)' \
  SYNTH_UNIT_NETLISTS='$(4)' SYNTH_UNIT_MODULES='$(5)' SYNTH_OUT='$(6)' \
  SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_SDC='$(SYNTH_SDC)' SYNTH_THREADS='$(SYNTH_THREADS)' \
  gatesyn tools/time.tcl

# Short report of a synthesis folder: the closing notes on cells and the
# layout estimate, then the script's reports. A log without them fails.
synth_report = grep -q '^== REPORT' $(1)/synth.log \
  || { echo "error: $(1)/synth.log holds no report"; exit 1; }; \
  { grep -h 'FLOW-04[0-6]' $(1)/synth.log; sed -n '/^== REPORT/,$$p' $(1)/synth.log; } > $(1)/report.txt; \
  for section in 'worst slack per path group' 'twenty worst endpoints' 'cell and macro counts' \
    'twenty worst paths'; do \
    grep -q "^== $$section" $(1)/report.txt || { echo "error: $(1)/report.txt has no $$section"; exit 1; }; \
  done; \
  grep -q '^worst slack' $(1)/report.txt || { echo "error: $(1)/report.txt has no worst slack"; exit 1; }

# One line per report: its worst slack and total negative slack.
synth_slack = printf '%-40s %s %s\n' '$(2)' \
  "$$(sed -n 's/^worst slack \(.*\)/\1/p' $(1)/report.txt | head -1)" \
  "$$(sed -n 's/^tns \(.*\)/tns \1/p' $(1)/report.txt | head -1)"

# LAYOUT
# The stock flow runs on laypnr, which takes OpenROAD's command line and Tcl.
# Arguments: design config, work folder, results folder, threads. -o keeps
# the flow from redoing its synthesis step over the netlist and constraints
# placed in the results folder, and MAKEFLAGS of the calling make is dropped.
PNR_EXE = $(shell command -v laypnr)
pnr_cmd = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(1) WORK_HOME=$(2) HEM_BUILD=$(abspath $(BUILD)) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(4) -o $(3)/1_2_yosys.v -o $(3)/1_2_yosys.sdc finish

# TOOLS
TOOLS = poppy gatesyn laypnr eqcheck
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version
