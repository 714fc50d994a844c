source [file join $::env(HEM_ROOT) syn pnr reset_timing.tcl]

# HOLD PADDING AT THE CAPTURE REGISTERS
# Each tap reaches its lane's capture register through a few gates only, and
# hold repair pads every one of the 60,000 taps on its own. A chain in front
# of the register's D pin serves the fourteen taps of a bit at once. It is
# sized for the fast corner and taken only as far as setup at the slow corner
# allows, which is 30 ps of slack or, while setup still fails, the worst
# slack of the capture registers, so that no register ends worse than the
# worst one. Setup repair must not take the chain apart again, so it is kept
# as placed.
set pad_cell BUFx2_ASAP7_75t_R
set pad_fast 11.0  ;# ps per buffer at BC
set pad_slow 30.0  ;# ps per buffer at WC
set pad_setup_kept 30.0
set pad_hold_target [expr {$::env(HOLD_SLACK_MARGIN) + 2.0}]
set pad_most 40

estimate_parasitics -placement
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set padded_registers 0
set pad_buffers 0
set pad_short 0
set pad_registers {}
set pad_floor $pad_setup_kept
foreach register [get_cells -filter "is_sequential == true" *] {
  set name [get_full_name $register]
  if {![string match "u_path.g_lane*.u_rewrite.tap_*" $name]} {
    continue
  }
  foreach pin [get_pins -of_objects $register] {
    if {[get_property $pin lib_pin_name] eq "D"} {
      lappend pad_registers $register $pin
      set pad_floor [expr {min($pad_floor, [get_property $pin slack_max])}]
    }
  }
}

foreach {register data_pin} $pad_registers {
  set hold [get_property $data_pin slack_min]
  set setup [get_property $data_pin slack_max]
  if {$hold >= $pad_hold_target} {
    continue
  }
  set wanted [expr {int(ceil(($pad_hold_target - $hold) / $pad_fast))}]
  set allowed [expr {int(floor(($setup - $pad_floor) / $pad_slow))}]
  set count [expr {min($wanted, $allowed, $pad_most)}]
  if {$count < $wanted} {
    incr pad_short
  }
  if {$count <= 0} {
    continue
  }

  lassign [[sta::sta_to_db_inst $register] getLocation] x y
  set location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
  for {set i 0} {$i < $count} {incr i} {
    set buffer [insert_buffer -buffer_cell $pad_cell -load_pins $data_pin -location $location \
      -buffer_name hold_pad]
    set_dont_touch $buffer
  }
  incr padded_registers
  incr pad_buffers $count
}
puts "Hold padding: $pad_buffers buffers in front of $padded_registers capture registers,\
  $pad_short registers with less than they want for setup, setup kept above\
  [format %.1f $pad_floor] ps"

detailed_placement
estimate_parasitics -placement

# TIMING REPAIR
# The stock repair after the clock tree is skipped (SKIP_CTS_REPAIR_TIMING),
# because its hold step would pad the taps one by one before the chains are
# in. The same repair of setup and then hold runs here instead, after the
# padding, with room for more buffers than the stock step allows. Reaching
# the cap is then a warning, as it is in the stock step.
repair_timing_helper -max_buffer_percent 40 -warn_on_max_buffer_count
detailed_placement
check_placement -verbose
