# Timing of the whole block from the netlists of the top and its units.
proc setting {name} {
  if {![info exists ::env($name)]} {
    error "$name is not set"
  }
  return $::env($name)
}

proc read_text {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out
set_thread_count [setting SYNTH_THREADS]

foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}

# BOX NAMES
# The top run names each black box by its parameters (SV-071). A unit is
# matched to the box of its module whose integer parameters have the values
# of the unit's run, and a box without a unit stops the run.
set boxes [dict create]
foreach line [split [read_text [setting SYNTH_TOP_LOG]] "\n"] {
  if {[regexp {\[SV-071\] [^ ]+ ([A-Za-z0-9_]+)__([0-9a-f]+) stands for ([A-Za-z0-9_]+) #\((.*)\)$} \
         $line -> module hash same params]} {
    dict set boxes "${module}__$hash" [list $module $params]
  }
}

proc param_value {params name} {
  if {![regexp "\\.${name}\\((\[0-9\]+'s?\[hd\])?(\[0-9a-fA-F\]+)\\)" $params -> base digits]} {
    return ""
  }
  if {[string match "*h" $base]} {
    return [expr "0x$digits"]
  }
  return [expr {$digits + 0}]
}

set assembled $out/assembled.v
set target [open $assembled w]
puts $target [read_text [setting SYNTH_TOP_NETLIST]]
set used {}
foreach {module overrides netlist} [setting SYNTH_UNIT_NETLISTS] {
  set names {}
  dict for {box entry} $boxes {
    lassign $entry box_module params
    if {$box_module ne $module} {
      continue
    }
    set fits 1
    foreach override [split $overrides ","] {
      if {$override eq "-"} {
        continue
      }
      lassign [split $override "="] name value
      if {[param_value $params $name] ne $value} {
        set fits 0
      }
    }
    if {$fits} {
      lappend names $box
    }
  }
  if {[llength $names] > 1} {
    error "unit $module $overrides fits several boxes: $names"
  }
  if {[llength $names] == 0} {
    set names [list $module]
  }
  set name [lindex $names 0]
  lappend used $name
  set text [read_text $netlist]
  if {![regsub "\nmodule $module\\(" "\n$text" "\nmodule $name\(" text]} {
    error "no module $module in $netlist"
  }
  puts $target $text
  puts "unit $module $overrides as $name"
}
close $target
dict for {box entry} $boxes {
  if {[lsearch -exact $used $box] < 0} {
    error "black box $box ([lindex $entry 0]) has no unit netlist"
  }
}

read_rtl -top $top $assembled
link_design -as_written $top
read_sdc [setting SYNTH_SDC]

# REPORTS
# Path groups are the ports, each unit place and the glue logic of the top,
# taken by where a path ends.
puts "== REPORT $top"

set places {}
foreach line [split [read_text [setting SYNTH_TOP_NETLIST]] "\n"] {
  if {[regexp {^\s+([A-Za-z0-9_]+) \\?([^ ]+) +\($} $line -> module place]} {
    if {[dict exists $boxes $module] || [lsearch -exact [setting SYNTH_UNIT_MODULES] $module] >= 0} {
      lappend places $place
    }
  }
}

set place_set [dict create]
foreach place $places {
  dict set place_set $place 1
}
set cells [get_cells *]
set groups [dict create]
foreach cell $cells {
  set name [get_full_name $cell]
  set group glue
  set dot [string first . $name]
  while {$dot > 0} {
    set prefix [string range $name 0 [expr {$dot - 1}]]
    if {[dict exists $place_set $prefix]} {
      set group $prefix
      break
    }
    set dot [string first . $name [expr {$dot + 1}]]
  }
  dict lappend groups $group $cell
}

puts "== worst slack per path group"
puts "group inputs"
report_checks -from [all_inputs -no_clocks] -format end -path_count 1
puts "group outputs"
report_checks -to [all_outputs] -format end -path_count 1
foreach group [lsort [dict keys $groups]] {
  puts "group $group"
  report_checks -to [dict get $groups $group] -format end -path_count 1
}
report_worst_slack -max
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
puts "registers [llength [all_registers -cells]]"
puts "macros [llength $macros]"
dict for {kind count} $macro_count {
  puts "macro $kind $count"
}
report_design_area

puts "== twenty worst paths"
report_checks -path_count 20
