# Synthesis of one unit, or of the top with the units as black boxes.
proc setting {name {default ""}} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  if {$default ne ""} {
    return $default
  }
  error "$name is not set"
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out
set_thread_count [setting SYNTH_THREADS 2]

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

# Units left to their own runs are black boxes named by their parameters, so
# that each place can be matched with the netlist of its run.
set options [list -top $top]
foreach parameter [setting SYNTH_PARAMS " "] {
  lappend options -parameter $parameter
}
foreach macro [setting SYNTH_MACROS] {
  lappend options -blackbox $macro
}
set boxes [setting SYNTH_BOXES " "]
foreach box $boxes {
  lappend options -blackbox $box
}
if {[llength $boxes] > 0} {
  lappend options -boxes_by_parameters
}
read_rtl {*}$options {*}$sources

# Registers keep their polarity so that equivalence checking can pair them.
set_design_rules -same_polarity

# Buffer trees on nets to many register and macro pins are built and kept
# here, not left to layout, so that the netlist timing counts them.
set_layout_estimate -figures {pin_trees 4 hand_over 0}
link_design $top
read_sdc [setting SYNTH_SDC]
# The inner stages guide the equivalence checker and leave the netlist as it is.
set extra {}
set stages [setting SYNTH_STAGES " "]
if {[string trim $stages] ne ""} {
  lappend extra -stages $stages
}
synthesize -effort [setting SYNTH_EFFORT medium] -goal speed {*}$extra

write_verilog $out/netlist.v

# REPORTS
# Everything after the REPORT line is copied into the short report.
puts "== REPORT $top [setting SYNTH_PARAMS " "]"

puts "== worst slack per path group"
puts "group inputs"
report_checks -from [all_inputs -no_clocks] -format end -path_count 1
puts "group outputs"
report_checks -to [all_outputs] -format end -path_count 1
puts "group internal"
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -format end -path_count 1
set macros [get_cells * -filter "is_macro == true"]
if {[llength $macros] > 0} {
  puts "group from macros"
  report_checks -from $macros -format end -path_count 1
  puts "group to macros"
  report_checks -to $macros -format end -path_count 1
}
report_worst_slack -max
report_tns

puts "== twenty worst endpoints"
report_checks -format end -path_count 20

puts "== cell and macro counts"
set cells [get_cells *]
set macro_count [dict create]
foreach macro $macros {
  dict incr macro_count [get_property $macro ref_name]
}
puts "cells [llength $cells]"
puts "registers [llength [all_registers -cells]]"
puts "macros [llength $macros]"
dict for {kind count} $macro_count {
  puts "macro $kind $count"
}
report_design_area

puts "== twenty worst paths"
report_checks -path_count 20
