# WORST PATHS BY KIND
# The worst setup path at WC of each kind, and the worst setup path at BC and
# hold path at each corner, each with its cells, for the notes on a miss.
set paths_storage [all_registers]
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend paths_storage [get_cells [$inst getName]]
  }
}
set paths_inputs [all_inputs -no_clocks]
set paths_outputs [all_outputs]
set paths_kinds [list \
  pass_through [list -from $paths_inputs -to $paths_outputs] \
  input_to_storage [list -from $paths_inputs -to $paths_storage] \
  storage_to_output [list -from $paths_storage -to $paths_outputs] \
  storage_to_storage [list -from $paths_storage -to $paths_storage]]

set paths_file $::env(REPORTS_DIR)/6_paths.rpt
set paths_handle [open $paths_file w]
close $paths_handle
foreach {kind range} $paths_kinds {
  set paths_handle [open $paths_file a]
  puts $paths_handle "== setup WC $kind"
  close $paths_handle
  report_checks {*}$range -path_delay max -corner WC -group_path_count 1 \
    -fields {fanout} -digits 1 >> $paths_file
}
foreach {title min_max corner} {"setup BC" max BC "hold WC" min WC "hold BC" min BC} {
  set paths_handle [open $paths_file a]
  puts $paths_handle "== $title"
  close $paths_handle
  report_checks -path_delay $min_max -corner $corner -group_path_count 1 -fields {fanout} \
    -digits 1 -format full_clock_expanded >> $paths_file
}
set paths_handle [open $paths_file a]
puts $paths_handle "== clock latency"
close $paths_handle
report_clock_latency -digits 1 >> $paths_file
