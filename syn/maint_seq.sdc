# COMMON BUDGET
# The layout's constraints read the common budget themselves, with the ports
# referred to a clock pin, and set port_reference before this file.
if {![info exists port_reference]} {
  source [file join [file dirname [info script]] unit.sdc]
  set port_reference {}
}

# PASS-THROUGH PORTS
# The probes of a wave (the top bits of wave_i) and wave_valid_i reach probe_o
# without a register. The inputs keep the common arrival, because the range
# walk passes the tree engine's wave on to them and that path takes nearly all
# of the driver's share. The lane ingress registers probe_o after little
# logic, so probe_o is due 975 ps before the end of the cycle and the path
# here gets 175 ps. With the glue share of the common budget, the ingress then
# takes probe_o as arriving at 2,625 ps.
set through_out 975

# The zero minimum delays count the clock uncertainty on both sides of a
# border, because every output holds for it after the edge and every input is
# held from the edge. The probes reach no register here, so they take the
# uncertainty that the driver holds as their minimum arrival. A wire through
# the unit then holds without a delay of its own, and the lane ingress behind
# it still counts the uncertainty once. wave_valid_i also reaches registers
# and keeps the zero minimum.
set through_hold 50

set probe_bits [llength [get_ports probe_o]]
set wave_bits [llength [get_ports wave_i]]
set through_probes [get_ports "wave_i\[[expr {$wave_bits - 1}]:[expr {$wave_bits - $probe_bits}]\]"]
set through_outputs [get_ports probe_o]

unset_input_delay -clock [get_clocks clk] $through_probes
unset_output_delay -clock [get_clocks clk] $through_outputs
set_input_delay -max $budget_in -clock clk {*}$port_reference $through_probes
set_input_delay -min $through_hold -clock clk {*}$port_reference $through_probes
set_output_delay -max $through_out -clock clk {*}$port_reference $through_outputs
set_output_delay -min $hold_min -clock clk {*}$port_reference $through_outputs
