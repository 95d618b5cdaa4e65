# port sides of a unit laid out alone

# The IMs stand at the left edge of the top and the OMs at the right, both
# placed unturned, so the ingress pins of an IM go on its left side and the
# egress pins of an OM on its right side, beside the edge pins of their
# ports. The other pins are left to the pin placer, because the fabric pins
# of the IM all on its right side made global routing fail with congestion.
set port_side [dict create akm_input_module left akm_output_module right]

set block [ord::get_db_block]
set design [$block getName]
if {![dict exists $port_side $design]} {
  error "unit_pins.tcl: no port side for $design"
}

set port_pins {}
foreach bterm [$block getBTerms] {
  if {[regexp {^(s|m)_axis_} [$bterm getName]]} {
    lappend port_pins [$bterm getName]
  }
}
if {[llength $port_pins] == 0} {
  error "unit_pins.tcl: no port pins on $design"
}
puts "unit_pins.tcl: [llength $port_pins] port pins on the [dict get $port_side $design] side"

set_io_pin_constraint -pin_names $port_pins -region [dict get $port_side $design]:*
