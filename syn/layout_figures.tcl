# sign-off figures for check_layout.py, with the routed parasitics loaded

proc slack_of {delay corner} {
  with_output_to_variable text {
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 1
  }
  set slacks {}
  foreach line [split $text "\n"] {
    if {[regexp {^\S+\s+(-?[0-9.]+)$} [string trim $line] -> value]} {
      lappend slacks $value
    }
  }
  if {[llength $slacks] == 0} {
    error "no slack for $delay at $corner in: $text"
  }
  return [tcl::mathfunc::min {*}$slacks]
}

set out [open $::env(REPORTS_DIR)/layout_figures.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

puts $out "design $::env(DESIGN_NAME)"
puts $out [format "clock_period_ps %.1f" [get_property [get_clocks clk] period]]

# timing per corner
foreach corner $::env(CORNERS) {
  puts $out "setup_slack_ps $corner [slack_of max $corner]"
  puts $out "hold_slack_ps $corner [slack_of min $corner]"
}

# signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted"

# instances
set standard 0
set macros 0
set physical 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set size [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST CORE_ANTENNACELL}
            || [string match DECAP* [$master getName]] || [string match FILLER* [$master getName]]} {
    incr physical
    continue
  } else {
    incr standard
  }
  set area [expr {$area + $size}]
}
puts $out "standard_cells $standard"
puts $out "registers [llength [all_registers -cells]]"
puts $out "macros $macros"
puts $out "physical_cells $physical"
puts $out [format "cell_area_um2 %.1f" $area]

set die [$block getDieArea]
puts $out [format "die_um %.2f %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
close $out
