# LAYOUT SUMMARY
# The figures of the layout table, setup and hold at both corners, with the
# parasitics of the final report. Slacks are in picoseconds and areas in
# square microns.
proc summary_ps {seconds} {
  return [format %.1f [expr {$seconds * 1e12}]]
}

set summary [open $::env(REPORTS_DIR)/6_summary.rpt w]
set slow [sta::find_scene WC]
set fast [sta::find_scene BC]

puts $summary "== setup WC"
puts $summary "worst_slack [summary_ps [sta::worst_slack_scene $slow max]]"
puts $summary "tns [summary_ps [sta::total_negative_slack_scene_cmd $slow max]]"

# A unit alone fails its budget on every path from an input straight to an
# output, so the worst path between its own registers and macros is given
# apart. The slack of a path is in library units (ps).
set storage [all_registers]
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend storage [get_cells [$inst getName]]
  }
}
set internal [find_timing_paths -from $storage -to $storage -path_delay max \
  -scenes $slow -sort_by_slack -group_path_count 1]
if {[llength $internal] == 0} {
  puts $summary "internal_worst_slack none"
  puts $summary "internal_start none"
  puts $summary "internal_end none"
} else {
  set path [lindex $internal 0]
  puts $summary "internal_worst_slack [format %.1f [get_property $path slack]]"
  puts $summary "internal_start [get_full_name [get_property $path startpoint]]"
  puts $summary "internal_end [get_full_name [get_property $path endpoint]]"
}

# FAILING ENDPOINTS
# Endpoints with negative setup slack, counted once in all and once for each
# kind of path that fails there. A pass-through runs from an input port to an
# output port without a register.
proc summary_failing {from to} {
  set ends [find_timing_paths {*}$from {*}$to -path_delay max -scenes [sta::find_scene WC] \
    -slack_max 0 -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
  set count 0
  set worst none
  foreach end $ends {
    set slack [get_property $end slack]
    if {$slack < 0} {
      incr count
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$worst ne "none"} {
    set worst [format %.1f $worst]
  }
  return [list $count $worst]
}

set inputs [list -from [all_inputs -no_clocks]]
set outputs [list -to [all_outputs]]
set kinds [list \
  failing {} {} \
  pass_through $inputs $outputs \
  input_to_storage $inputs [list -to $storage] \
  storage_to_output [list -from $storage] $outputs \
  storage_to_storage [list -from $storage] [list -to $storage]]
foreach {kind from to} $kinds {
  lassign [summary_failing $from $to] count worst
  puts $summary "${kind}_endpoints $count"
  puts $summary "${kind}_worst_slack $worst"
}

foreach {check corner scene min_max} [list setup BC $fast max hold WC $slow min hold BC $fast min] {
  puts $summary "== $check $corner"
  puts $summary "worst_slack [summary_ps [sta::worst_slack_scene $scene $min_max]]"
  puts $summary "tns [summary_ps [sta::total_negative_slack_scene_cmd $scene $min_max]]"
}

# UNROUTED NETS
# A signal net that joins two pins or more and has no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "== route"
puts $summary "unrouted_nets $unrouted"

# Fillers, decaps, taps and end caps are left out of the cell count and the
# area.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || $type eq "CORE_WELLTAP" || [string match "ENDCAP*" $type]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

puts $summary "== area"
puts $summary "core_area [format %.1f $core_area]"
puts $summary "cell_area [format %.1f $cell_area]"
puts $summary "macro_area [format %.1f $macro_area]"
puts $summary "utilization [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]"

puts $summary "== counts"
puts $summary "cells $cells"
puts $summary "macros $macros"
close $summary

source [file join $::env(HEM_ROOT) syn pnr paths.tcl]
