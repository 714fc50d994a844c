# MACRO GRID
# The macros stand in columns of HEM_MACRO_ROWS, filled up the first column,
# down the next and so on, in the order family, memory column, memory row.
# The tiles of one memory column, which share a row mux, then sit together.
# Every pin of a fakeram is on its left edge, so each column has a channel
# of HEM_MACRO_GAP_X on its left for the pins and the mux cells.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set rows $::env(HEM_MACRO_ROWS)
set gap_x [expr {round($::env(HEM_MACRO_GAP_X) * $dbu)}]
set gap_y [expr {round($::env(HEM_MACRO_GAP_Y) * $dbu)}]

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
    if {[regexp "${pattern}\\\[(\[0-9\]+)\\\]" [$inst getName] -> index]} {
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
  set x [expr {$x0 + $column * $pitch_x}]
  set y [expr {$y0 + $row * $pitch_y}]
  set master [$inst getMaster]
  if {$x + [$master getWidth] > [$core xMax] || $y + [$master getHeight] > [$core yMax]} {
    error "macro grid: [$inst getName] does not fit in the core"
  }
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  incr index
}
puts "macro grid: [llength $macros] macros in [expr {($index + $rows - 1) / $rows}] columns of $rows,\
  pitch [expr {double($pitch_x) / $dbu}] by [expr {double($pitch_y) / $dbu}] um"
