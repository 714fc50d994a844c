# COMMON BUDGET
# The layout's constraints read the common budget themselves, with the ports
# referred to a clock pin, and set port_reference before this file.
if {![info exists port_reference]} {
  source [file join [file dirname [info script]] unit.sdc]
  set port_reference {}
}

# PASS-THROUGH PORTS
# The probes of a wave (the top bits of wave_i) and wave_valid_i reach probe_o
# without a register. The probes keep the common arrival, because the range
# walk passes the tree engine's wave on to them and that path takes nearly all
# of the driver's share. wave_valid_i comes from registers of either unit with
# less logic, so it arrives at 55% of the cycle, and the range walk must drive
# wave_valid_o by 33% of it. The lane ingress registers probe_o after little
# logic, so probe_o is due 975 ps before the end of the cycle and the path
# here gets 175 ps from the probes and 325 ps from wave_valid_i. With the glue
# share of the common budget, the ingress then takes probe_o as arriving at
# 2,625 ps.
set through_valid_in [expr {0.55 * $clock_period}]
set through_out 975

# The zero minimum delays count the clock uncertainty on both sides of a
# border, because every output holds for it after the edge and every input is
# held from the edge. The probes reach no register here, so they take the
# uncertainty that the driver holds as their minimum arrival. A wire through
# the unit then holds without a delay of its own, and the lane ingress behind
# it still counts the uncertainty once. wave_valid_i also reaches registers
# and keeps the zero minimum, and its earlier arrival leaves room for the
# delay that hold then needs on its way to probe_o.
set through_hold 50

set probe_bits [llength [get_ports probe_o]]
set wave_bits [llength [get_ports wave_i]]
set through_probes [get_ports "wave_i\[[expr {$wave_bits - 1}]:[expr {$wave_bits - $probe_bits}]\]"]
set through_valid [get_ports wave_valid_i]
set through_outputs [get_ports probe_o]

unset_input_delay -clock [get_clocks clk] [concat $through_probes $through_valid]
unset_output_delay -clock [get_clocks clk] $through_outputs
set_input_delay -max $budget_in -clock clk {*}$port_reference $through_probes
set_input_delay -min $through_hold -clock clk {*}$port_reference $through_probes
set_input_delay -max $through_valid_in -clock clk {*}$port_reference $through_valid
set_input_delay -min $hold_min -clock clk {*}$port_reference $through_valid
set_output_delay -max $through_out -clock clk {*}$port_reference $through_outputs
set_output_delay -min $hold_min -clock clk {*}$port_reference $through_outputs
