# MACRO GRID
# The macros stand in columns of HEM_MACRO_ROWS, filled up the first column,
# down the next and so on, in the order family, memory column, memory row.
# The tiles of one memory column, which share a row mux, then sit together.
# Every pin of a fakeram is on its left edge, so each column has a channel
# of HEM_MACRO_GAP_X on its pin side.
#
# With HEM_MACRO_PAIRS set, every second column is mirrored, so that two
# columns face one channel and stand back to back with the next pair. With
# HEM_MACRO_BAND set, bands of that height (um) for the standard cells run
# across the die above each row of macros that HEM_MACRO_BANDS_AFTER lists
# (rows count from 0 at the bottom).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set rows $::env(HEM_MACRO_ROWS)
set gap_x [expr {round($::env(HEM_MACRO_GAP_X) * $dbu)}]
set gap_y [expr {round($::env(HEM_MACRO_GAP_Y) * $dbu)}]
set paired [expr {[info exists ::env(HEM_MACRO_PAIRS)] && $::env(HEM_MACRO_PAIRS)}]
set band 0
set bands_after {}
if {[info exists ::env(HEM_MACRO_BAND)] && $::env(HEM_MACRO_BAND) > 0} {
  set band [expr {round($::env(HEM_MACRO_BAND) * $dbu)}]
  set bands_after $::env(HEM_MACRO_BANDS_AFTER)
}

# Positions are kept on the M4 track pitch, so that the macro pins lie on
# tracks.
set step [expr {round(0.048 * $dbu)}]
proc grid_snap {value step} {
  return [expr {int(ceil(double($value) / $step)) * $step}]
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
  foreach pattern {g_family g_col g_row_tiles} {
    # The database escapes the brackets of the flattened names.
    if {[regexp [format {%s\\?\[([0-9]+)\\?\]} $pattern] [$inst getName] -> index]} {
      lappend key $index
    } else {
      lappend key 0
    }
  }
  lappend macros [list {*}$key [$inst getName] $inst]
  set width [expr {max($width, [$master getWidth])}]
  set height [expr {max($height, [$master getHeight])}]
}
foreach field {2 1 0} {
  set macros [lsort -integer -index $field $macros]
}

# PLACE
set pitch_x [grid_snap [expr {$width + $gap_x}] $step]
set pitch_pair [grid_snap [expr {2 * $width + $gap_x}] $step]
set mirror_x [grid_snap [expr {$width + $gap_x}] $step]
set band [grid_snap $band $step]
set pitch_y [grid_snap [expr {$height + $gap_y}] $step]
set x0 [grid_snap [expr {[$core xMin] + $gap_x}] $step]
set y0 [grid_snap [expr {[$core yMin] + $gap_y / 2}] $step]
set index 0
foreach macro $macros {
  set inst [lindex $macro 4]
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  if {$column % 2} {
    set row [expr {$rows - 1 - $row}]
  }
  set orient R0
  if {$paired} {
    set x [expr {$x0 + ($column / 2) * $pitch_pair}]
    if {$column % 2} {
      set x [expr {$x + $mirror_x}]
    } else {
      set orient MY
    }
  } else {
    set x [expr {$x0 + $column * $pitch_x}]
  }
  set y [expr {$y0 + $row * $pitch_y}]
  foreach after $bands_after {
    if {$row > $after} {
      set y [expr {$y + $band}]
    }
  }
  set master [$inst getMaster]
  if {$x + [$master getWidth] > [$core xMax] || $y + [$master getHeight] > [$core yMax]} {
    error "macro grid: [$inst getName] does not fit in the core"
  }
  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  incr index
}
puts "macro grid: [llength $macros] macros in [expr {($index + $rows - 1) / $rows}] columns of $rows,\
  pitch [expr {double($pitch_x) / $dbu}] by [expr {double($pitch_y) / $dbu}] um,\
  pair pitch [expr {double($pitch_pair) / $dbu}] um, band [expr {double($band) / $dbu}] um"
foreach macro [lrange $macros 0 1] {
  set box [[lindex $macro 4] getBBox]
  puts "macro grid: [lindex $macro 3] [[lindex $macro 4] getOrient]\
    [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}]\
    [expr {double([$box xMax]) / $dbu}] [expr {double([$box yMax]) / $dbu}]"
}
