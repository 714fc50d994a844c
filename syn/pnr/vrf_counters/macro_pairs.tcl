# MACRO PAIRS
# The macros stand in columns of HEM_MACRO_ROWS, in the order memory column,
# memory row, so that the tiles of one memory column sit together. Columns
# go in pairs HEM_MACRO_PAIR_PITCH (um) apart, starting HEM_MACRO_MARGIN in
# from the core edge. The left column of a pair is mirrored (MY), so that
# both face the channel of HEM_MACRO_CHANNEL between them and no pin edge
# faces the core edge or the back of another macro.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set rows $::env(HEM_MACRO_ROWS)
set margin [expr {round($::env(HEM_MACRO_MARGIN) * $dbu)}]
set channel [expr {round($::env(HEM_MACRO_CHANNEL) * $dbu)}]
set pair_pitch [expr {round($::env(HEM_MACRO_PAIR_PITCH) * $dbu)}]
set gap_y [expr {round($::env(HEM_MACRO_GAP_Y) * $dbu)}]

# PIN TRACKS
# Every pin is a 24 nm square at the pin edge, 24 nm from the end of one of
# the macro's own M4 power rails. A via on an M5 or M3 track that crosses
# the outer part of a pin spreads its M4 to within spacing of that rail.
# Each column is therefore moved by less than one period of the M3 and M5
# tracks so that the first M5 track inside its pin edge lies 19 nm deep and
# the first M3 track 16 to 30 nm deep. A via there would reach the rail, so
# the router enters the pins by M4 from the channel and drops its vias
# outside the macro.
set depth_m5 [expr {round(0.019 * $dbu)}]
set depth_m3_min [expr {round(0.016 * $dbu)}]
set depth_m3_max [expr {round(0.030 * $dbu)}]

proc track_grid {block tech name axis} {
  set grid [$block findTrackGrid [$tech findLayer $name]]
  set positions [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [lindex $positions 0] [expr {[lindex $positions 1] - [lindex $positions 0]}]]
}
lassign [track_grid $block $tech M5 x] origin_m5 step_m5
lassign [track_grid $block $tech M3 x] origin_m3 step_m3
lassign [track_grid $block $tech M4 y] origin_m4 step_m4
set period $step_m5
while {$period % $step_m3} {
  incr period $step_m5
}

# Depth of the first track at or inside a pin edge at x, for pins on the
# right edge (facing 1) or the left edge (facing -1).
proc track_depth {x facing origin step} {
  if {$facing > 0} {
    return [expr {($x - $origin) % $step}]
  }
  return [expr {($origin - $x) % $step}]
}

# Shift of a column toward its channel, less than one period, with the M5
# depth nearest its aim and then the M3 depth nearest the middle of its
# range.
proc pin_shift {edge facing} {
  foreach name {depth_m5 depth_m3_min depth_m3_max origin_m5 step_m5 origin_m3 step_m3 period} {
    upvar #0 $name $name
  }
  set best {}
  for {set shift 0} {$shift < $period} {incr shift} {
    set x [expr {$edge + $facing * $shift}]
    set m3 [track_depth $x $facing $origin_m3 $step_m3]
    if {$m3 < $depth_m3_min || $m3 > $depth_m3_max} {
      continue
    }
    set miss [expr {abs([track_depth $x $facing $origin_m5 $step_m5] - $depth_m5) * $step_m3 \
      + abs(2 * $m3 - $depth_m3_min - $depth_m3_max)}]
    if {$best eq {} || $miss < [lindex $best 1]} {
      set best [list $shift $miss]
    }
  }
  if {$best eq {}} {
    error "macro pairs: no shift puts the tracks in place at the pin edge at $edge"
  }
  return [expr {$facing * [lindex $best 0]}]
}

# ORDER
set macros {}
set width 0
set height 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set key {}
  foreach pattern {g_col g_row_tiles} {
    # The database escapes the brackets of the flattened names.
    if {[regexp [format {%s\\?\[([0-9]+)\\?\]} $pattern] [$inst getName] -> index]} {
      lappend key $index
    } else {
      lappend key 0
    }
  }
  lappend macros [list {*}$key $inst]
  set width [expr {max($width, [$master getWidth])}]
  set height [expr {max($height, [$master getHeight])}]
}
set macros [lsort -integer -index 1 $macros]
set macros [lsort -integer -index 0 $macros]

# M4 TRACKS
# The pins lie on M4 tracks when the first pin's centre does.
set master [[lindex $macros 0 2] getMaster]
foreach mterm [$master getMTerms] {
  if {[$mterm getSigType] eq "SIGNAL"} {
    set box [$mterm getBBox]
    set pin_y [expr {([$box yMin] + [$box yMax]) / 2}]
    break
  }
}
set y0 [expr {[$core yMin] + $margin}]
set y0 [expr {$y0 + ($origin_m4 - $y0 - $pin_y) % $step_m4}]
set pitch_y [expr {int(ceil(double($height + $gap_y) / $step_m4)) * $step_m4}]

# PLACE
if {$pair_pitch < 2 * $width + $channel} {
  error "macro pairs: a pair pitch of $::env(HEM_MACRO_PAIR_PITCH) um does not hold two macros and the channel"
}
set x0 [expr {[$core xMin] + $margin}]
set columns_x {}
set index 0
foreach macro $macros {
  set inst [lindex $macro 2]
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set pair [expr {$column / 2}]
  if {$column % 2} {
    set orient R0
    set x [expr {$x0 + $pair * $pair_pitch + $width + $channel}]
    set x [expr {$x + [pin_shift $x -1]}]
  } else {
    set orient MY
    set x [expr {$x0 + $pair * $pair_pitch}]
    set x [expr {$x + [pin_shift [expr {$x + $width}] 1]}]
  }
  set y [expr {$y0 + $row * $pitch_y}]
  set master [$inst getMaster]
  if {$x + [$master getWidth] > [$core xMax] || $y + [$master getHeight] > [$core yMax]} {
    error "macro pairs: [$inst getName] does not fit in the core"
  }
  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  if {$row == 0} {
    lappend columns_x [format %.3f [expr {double($x) / $dbu}]]
  }
  incr index
}
puts "macro pairs: [llength $macros] macros in [expr {($index + $rows - 1) / $rows}] columns of $rows,\
  pitch [expr {double($pitch_y) / $dbu}] um, columns at x $columns_x"
