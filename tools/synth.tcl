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
# Everything after the REPORT line is copied into the short report. Path
# groups are the ports and the top-level instances, each named by where its
# paths end.
write_verilog $out/$top.v
puts "== REPORT $top"

puts "== worst slack per path group"
puts "group inputs"
report_checks -from [all_inputs] -format end -path_count 1
puts "group outputs"
report_checks -to [all_outputs] -format end -path_count 1
set groups {}
set cells [get_cells *]
foreach cell $cells {
  set name [get_full_name $cell]
  set dot [string first . $name]
  if {$dot > 0} {
    dict set groups [string range $name 0 [expr {$dot - 1}]] 1
  }
}
foreach group [lsort [dict keys $groups]] {
  puts "group $group"
  report_checks -to [get_cells $group.*] -format end -path_count 1
}
report_wns
report_tns

puts "== twenty worst endpoints"
report_checks -format end -path_count 20

puts "== cell and macro counts"
set macros [get_cells * -filter "is_macro == true"]
set macro_count [dict create]
foreach macro $macros {
  dict incr macro_count [get_property $macro ref_name]
}
puts "cells [llength $cells]"
puts "macros [llength $macros]"
dict for {kind count} $macro_count {
  puts "macro $kind $count"
}
report_design_area

puts "== twenty worst paths"
report_checks -path_count 20
report_cell_usage
