# pin sides of a unit laid out alone

# The IMs stand at the left edge of the top and the OMs at the right, both
# placed unturned. The ingress pins of an IM go on its left side and the
# egress pins of an OM on its right side, beside the edge pins of their
# ports. The fabric pins (links, schedule, notices and credits) go on the
# side facing the middle of the die, where the CMs and the other column are.
# The pin spacing of the flow spreads them along that whole side.
# The index pins are left to the pin placer. The top ties them to constants,
# so no signal runs between them and another unit.
set outer_side [dict create akm_input_module left akm_output_module right]
set inner_side [dict create akm_input_module right akm_output_module left]

set block [ord::get_db_block]
set design [$block getName]
if {![dict exists $outer_side $design]} {
  error "unit_pins.tcl: no pin sides for $design"
}

set outer_pins {}
set inner_pins {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[regexp {^(s|m)_axis_} $name]} {
    lappend outer_pins $name
  } elseif {[regexp {^\\?(link|sched|notices|credits)\\?[\[.]} $name]} {
    lappend inner_pins $name
  }
}
if {[llength $outer_pins] == 0 || [llength $inner_pins] == 0} {
  error "unit_pins.tcl: found [llength $outer_pins] port pins and\
    [llength $inner_pins] fabric pins on $design"
}
puts "unit_pins.tcl: [llength $outer_pins] port pins on the\
  [dict get $outer_side $design] side, [llength $inner_pins] fabric pins on the\
  [dict get $inner_side $design] side"

set_io_pin_constraint -pin_names $outer_pins -region [dict get $outer_side $design]:*
set_io_pin_constraint -pin_names $inner_pins -region [dict get $inner_side $design]:*
