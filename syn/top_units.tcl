# unit places of the top level

# The IMs stand in a column at the left edge and the OMs in one at the right
# edge, each centered in its own share of the core height, and the CMs stand
# in a column at the middle. The ingress and egress pins of a module are put
# on the edge beside it.
set ::unit_edge_gap 20.0
set ::unit_grid 1.08

proc unit_kind_index {name} {
  if {[regexp {g_(im|cm|om)\\?\[([0-9]+)\\?\]} $name match kind index]} {
    return [list $kind $index]
  }
  return {}
}

proc unit_snap {value} {
  return [format %.3f [expr {round($value / $::unit_grid) * $::unit_grid}]]
}

# place of every unit instance as a dict of name to {x y}, in microns
proc unit_places {} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set core_lx [expr {[$core xMin] / double($dbu)}]
  set core_ly [expr {[$core yMin] / double($dbu)}]
  set core_ux [expr {[$core xMax] / double($dbu)}]
  set core_uy [expr {[$core yMax] / double($dbu)}]

  set units {}
  set counts [dict create im 0 cm 0 om 0]
  foreach inst [$block getInsts] {
    set kind_index [unit_kind_index [$inst getName]]
    if {$kind_index eq {} || ![[$inst getMaster] isBlock]} {
      continue
    }
    lappend units [list $inst {*}$kind_index]
    dict incr counts [lindex $kind_index 0]
  }

  set places [dict create]
  foreach unit $units {
    lassign $unit inst kind index
    set master [$inst getMaster]
    set width [expr {[$master getWidth] / double($dbu)}]
    set height [expr {[$master getHeight] / double($dbu)}]
    set share [expr {($core_uy - $core_ly) / [dict get $counts $kind]}]
    set y [expr {$core_ly + $index * $share + ($share - $height) / 2.0}]
    switch $kind {
      im {set x [expr {$core_lx + $::unit_edge_gap}]}
      om {set x [expr {$core_ux - $::unit_edge_gap - $width}]}
      default {set x [expr {($core_lx + $core_ux - $width) / 2.0}]}
    }
    dict set places [$inst getName] [list [unit_snap $x] [unit_snap $y] $height $kind $index]
  }
  return $places
}
