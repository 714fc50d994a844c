# LANE PIN GROUPS
# Each lane's capture takes one word a cycle from the fourteen node taps of
# its lane (two families, seven stages), through a select made from the
# taps' valid and wave fields. The pin placer alone scatters a bit's taps
# around the die, so the mux of one bit crosses it. The taps of each captured
# bit are placed as one pin group instead. The groups of lane 0 go on the
# left and bottom edges and those of lane 1 on the right and top edges, and
# the select's fields of each lane sit at the corner between its two edges,
# from where the select reaches every group of its lane over one side at
# most. Every other port is left to the placer.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set die_width [expr {double([$die dx]) / $dbu}]
set die_height [expr {double([$die dy]) / $dbu}]

foreach port [all_inputs] {
  set port_input([get_full_name $port]) 1
}

# Capture registers of each lane
set lanes {0 1}
foreach lane $lanes {
  set lane_ports($lane) {}
}
set capture_ports {}
foreach register [get_cells -filter "is_sequential == true" *] {
  set name [get_full_name $register]
  set register_lane -1
  foreach lane $lanes {
    if {[string first "u_path.g_lane\[$lane\].u_rewrite." $name] == 0} {
      set register_lane $lane
    }
  }
  if {$register_lane < 0} {
    continue
  }
  set inputs {}
  foreach pin [get_pins -of_objects $register] {
    if {[get_property $pin direction] eq "input" && ![get_property $pin is_clock]} {
      foreach start [get_fanin -to $pin -startpoints_only -flat] {
        set port [get_full_name $start]
        if {[info exists port_input($port)]} {
          lappend inputs $port
        }
      }
    }
  }
  set inputs [lsort -unique $inputs]
  if {[llength $inputs] == 0} {
    continue
  }
  foreach port $inputs {
    incr port_uses($port)
    set port_lane($port,$register_lane) 1
  }
  lappend capture_ports $register_lane $inputs
}

# A port that reaches one register alone belongs to that register's group.
# The ports that reach several registers of one lane, the select fields, go
# to the lane's corner, and those that reach both lanes to the placer.
set groups 0
set grouped 0
foreach lane $lanes {
  set lane_groups($lane) {}
  set lane_control($lane) {}
}
foreach {lane inputs} $capture_ports {
  set group {}
  foreach port $inputs {
    if {$port_uses($port) == 1} {
      lappend group $port
      set port_grouped($port) 1
    }
  }
  if {[llength $group] > 1} {
    lappend lane_groups($lane) $group
    incr groups
    incr grouped [llength $group]
  } elseif {[llength $group] == 1} {
    lappend lane_control($lane) [lindex $group 0]
  }
}
foreach port [array names port_uses] {
  if {[info exists port_grouped($port)]} {
    continue
  }
  set both [expr {[info exists port_lane($port,0)] && [info exists port_lane($port,1)]}]
  if {!$both} {
    lappend lane_control([expr {[info exists port_lane($port,0)] ? 0 : 1}]) $port
  }
}

# Each lane's groups are split between its two edges. About 36 pins fit into
# a micron of edge on its two pin layers, and 25 leave room for the spacing
# rule. The corners keep 3 um free of pins.
set corner 3.0
set edges(0) {left bottom}
set edges(1) {right top}
foreach lane $lanes {
  set control $lane_control($lane)
  set control_length [expr {max(8.0, [llength $control] / 25.0)}]
  lassign $edges($lane) first second
  if {$lane == 0} {
    set control_from $corner
    set control_to [expr {$corner + $control_length}]
    set second_from [expr {$control_to + 2.0}]
    set second_to [expr {$die_width - $corner}]
  } else {
    set control_to [expr {$die_width - $corner}]
    set control_from [expr {$control_to - $control_length}]
    set second_from $corner
    set second_to [expr {$control_from - 2.0}]
  }
  set first_range [format "%.1f-%.1f" $corner [expr {$die_height - $corner}]]
  set second_range [format "%.1f-%.1f" $second_from $second_to]
  set control_range [format "%.1f-%.1f" $control_from $control_to]

  set half [expr {([llength $lane_groups($lane)] + 1) / 2}]
  set first_pins [concat {*}[lrange $lane_groups($lane) 0 [expr {$half - 1}]]]
  set second_pins [concat {*}[lrange $lane_groups($lane) $half end]]
  set_io_pin_constraint -pin_names $first_pins -region $first:$first_range
  set_io_pin_constraint -pin_names $second_pins -region $second:$second_range
  set_io_pin_constraint -pin_names $control -region $second:$control_range
  foreach group $lane_groups($lane) {
    set_io_pin_constraint -group -pin_names $group
  }
  puts "Pin groups: lane $lane, [llength $lane_groups($lane)] groups on $first $first_range\
    and $second $second_range, [llength $control] select ports on $second $control_range"
}
puts "Pin groups: $groups groups with $grouped ports"
