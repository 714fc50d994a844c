# Synthesis of one build. The Makefile passes its settings in the environment.
proc setting {name} {
  if {![info exists ::env($name)]} {
    error "$name is not set"
  }
  return $::env($name)
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out
set_thread_count [setting SYNTH_THREADS]

# LIBRARIES
# The standard cells come first because the first library sets the units.
set libs [setting SYNTH_LIBS]
if {[llength $libs] == 0} {
  error "no Liberty files found"
}
foreach lib $libs {
  read_liberty $lib
}
set_dont_use -quiet [setting SYNTH_DONT_USE]

# SOURCES
set sources {}
set handle [open [setting SYNTH_LIST]]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    error "option in the file list is not handled: $line"
  }
  lappend sources $line
}
close $handle

set options [list -top $top]
foreach parameter [setting SYNTH_PARAMS] {
  lappend options -parameter $parameter
}
foreach macro [setting SYNTH_MACROS] {
  lappend options -blackbox $macro
}
read_rtl {*}$options {*}$sources

# Registers keep their polarity so that equivalence checking can pair them.
set_design_rules -same_polarity
link_design $top
read_sdc [setting SYNTH_SDC]
synthesize -effort high -goal speed

# REPORTS
write_verilog $out/$top.v
report_checks -path_delay min_max -path_count 5
report_wns
report_tns
report_cell_usage
report_design_area
