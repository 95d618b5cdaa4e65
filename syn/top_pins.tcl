# ingress pins beside their IM and egress pins beside their OM
source [file join [file dirname [info script]] top_units.tcl]

set block [ord::get_db_block]
set ports 0
set data_bits 0
foreach bterm [$block getBTerms] {
  if {[regexp {^s_axis_tvalid\\?\[} [$bterm getName]]} {
    incr ports
  } elseif {[regexp {^s_axis_tdata\\?\[} [$bterm getName]]} {
    incr data_bits
  }
}
set beat_width [expr {$data_bits / $ports}]

set modules 0
set spans [dict create]
dict for {name place} [unit_places] {
  lassign $place x y height kind index
  if {$kind eq "im"} {
    incr modules
  }
  dict set spans $kind $index [list $y [format %.3f [expr {$y + $height}]]]
}
set ports_per_module [expr {$ports / $modules}]

set pin_groups [dict create]
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {![regexp {^(s|m)_axis_(tdata|tvalid|tready|tlast|tuser)\\?\[([0-9]+)\\?\]$} $name match \
      side field bit]} {
    continue
  }
  set width [expr {$field eq "tdata" ? $beat_width : 1}]
  set module [expr {($bit / $width) / $ports_per_module}]
  dict lappend pin_groups "$side $module" $name
}

dict for {key names} $pin_groups {
  lassign $key side module
  set kind [expr {$side eq "s" ? "im" : "om"}]
  set edge [expr {$side eq "s" ? "left" : "right"}]
  lassign [dict get $spans $kind $module] low high
  set_io_pin_constraint -pin_names $names -region $edge:$low-$high
}
