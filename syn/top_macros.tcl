# fixed places of the units in the top level
source [file join [file dirname [info script]] top_units.tcl]

dict for {name place} [unit_places] {
  lassign $place x y
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  [[ord::get_db_block] findInst $name] setPlacementStatus LOCKED
}
