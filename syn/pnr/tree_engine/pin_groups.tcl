# NODE BIT GROUPS
# Bit b of every path buffer word is a mux of bit b of the 32 node taps (two
# lanes, two families, eight stages), and bit b of the three node words of
# the wave leaves from those buffers. The pin placer alone scatters these
# pins over the whole edge, so every bit's mux tree and its wires cross the
# die. The 32 taps and the three wave outputs of each node bit are kept
# together as one pin group instead. The widths are those of the full
# configuration, and a netlist with other port widths stops the flow.
set tap_words 32
set tap_width 2173
set node_width 2151
set wave_ops 3
set op_width 2388
set op_node_low 211
set wave_width 7619

proc port_count {pattern} {
  return [llength [get_ports -quiet $pattern]]
}

if {[port_count {tap_node_i[*]}] != $tap_words * $tap_width ||
    [port_count {wave_o[*]}] != $wave_width} {
  error "pin groups: tap_node_i has [port_count {tap_node_i[*]}] bits and wave_o\
    [port_count {wave_o[*]}], not [expr {$tap_words * $tap_width}] and $wave_width"
}

set grouped 0
for {set bit 0} {$bit < $node_width} {incr bit} {
  set group {}
  for {set word 0} {$word < $tap_words} {incr word} {
    lappend group "tap_node_i\[[expr {$word * $tap_width + $bit}]\]"
  }
  for {set op 0} {$op < $wave_ops} {incr op} {
    lappend group "wave_o\[[expr {$op * $op_width + $op_node_low + $bit}]\]"
  }
  set_io_pin_constraint -group -pin_names $group
  incr grouped [llength $group]
}
puts "Pin groups: $node_width node bits with $grouped ports"
