# WORD BIT GROUPS
# Every bit of each lane's word is a mux of the same bit of the taps of every
# memory, and the pin placer alone scatters those taps around the die, so the
# mux tree of one bit crosses it. The taps of both lanes and the output of
# each word bit are kept together as one pin group instead, and the ports
# that feed or leave the control logic are placed in the middle of the bottom
# edge.
set block [ord::get_db_block]

foreach port [all_inputs] {
  set port_input([get_full_name $port]) 1
}
foreach port [all_outputs] {
  set port_output([get_full_name $port]) 1
}

# Start points of the data pins of a register
proc data_starts {register} {
  set starts {}
  foreach pin [get_pins -of_objects $register] {
    if {[get_property $pin direction] eq "input" && ![get_property $pin is_clock]} {
      set starts [concat $starts [get_fanin -to $pin -startpoints_only -flat]]
    }
  }
  return $starts
}

# Taps of each lane register
foreach register [get_cells -filter "is_sequential == true" {lane_*}] {
  set taps {}
  foreach start [data_starts $register] {
    set name [get_full_name $start]
    if {[info exists port_input($name)]} {
      lappend taps $name
    }
  }
  set lane_taps([get_full_name $register]) $taps
}

# Taps of both lanes and outputs of each word register
set word_registers [get_cells -filter "is_sequential == true" {word_*}]
set word_ports {}
foreach register $word_registers {
  set inputs {}
  set outputs {}
  foreach start [data_starts $register] {
    set name [get_full_name $start]
    if {[info exists port_input($name)]} {
      lappend inputs $name
    } else {
      set source [get_full_name [get_cells -of_objects $start]]
      if {[info exists lane_taps($source)]} {
        set inputs [concat $inputs $lane_taps($source)]
      }
    }
  }
  foreach pin [get_pins -of_objects $register] {
    if {[get_property $pin direction] eq "output"} {
      foreach end [get_fanout -from $pin -endpoints_only -flat] {
        set name [get_full_name $end]
        if {[info exists port_output($name)]} {
          lappend outputs $name
        }
      }
    }
  }
  foreach name [lsort -unique [concat $inputs $outputs]] {
    incr port_uses($name)
  }
  lappend word_ports [lsort -unique [concat $inputs $outputs]]
}

# A port that reaches one word register alone belongs to its group.
set grouped 0
set groups 0
foreach ports $word_ports {
  set group {}
  foreach name $ports {
    if {$port_uses($name) == 1} {
      lappend group $name
      set port_grouped($name) 1
    }
  }
  if {[llength $group] > 1} {
    set_io_pin_constraint -group -pin_names $group
    incr groups
    incr grouped [llength $group]
  }
}

# Control ports
# Every other port that reaches logic. Outputs tied to a constant and ports
# without a connection are left to the placer.
set control {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[info exists port_grouped($name)]} {
    continue
  }
  if {[info exists port_output($name)]} {
    set driven 0
    foreach start [get_fanin -to $port -startpoints_only -flat] {
      if {[info exists port_input([get_full_name $start])]} {
        set driven 1
      } elseif {[get_property [get_cells -of_objects $start] is_sequential]} {
        set driven 1
      }
    }
    if {$driven} {
      lappend control $name
    }
  } elseif {[llength [get_fanout -from $port -endpoints_only -flat]] > 0} {
    lappend control $name
  }
}

# About 36 pins fit into a micron of edge on its two pin layers, and 25 leave
# room for the spacing rule.
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die dx] / 2.0) / $dbu}]
set half_width [expr {max(12.0, [llength $control] / 25.0 / 2.0)}]
set_io_pin_constraint -pin_names $control \
  -region bottom:[format %.1f [expr {$middle - $half_width}]]-[format %.1f [expr {$middle + $half_width}]]
puts "Pin groups: $groups word bits with $grouped ports, [llength $control] control ports\
  within [format %.1f [expr {2 * $half_width}]] um of the bottom middle"
