# Macro placement grid

# List the macros as name and instance pairs, in name order
proc mw_macro_list {} {
  set macros {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend macros [list [$inst getName] $inst]
    }
  }
  if {[llength $macros] == 0} {
    error "pnr: no macro to place"
  }
  return [lsort -index 0 $macros]
}

# Return the width and height of a macro in um
proc mw_macro_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] \
            [expr {double([$master getHeight]) / $dbu}]]
}

# Return the lower left corner, width and height of the core in um
proc mw_core_box {} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  return [list [expr {double([$core xMin]) / $dbu}] \
            [expr {double([$core yMin]) / $dbu}] \
            [expr {double([$core xMax] - [$core xMin]) / $dbu}] \
            [expr {double([$core yMax] - [$core yMin]) / $dbu}]]
}

# Round to whole placement sites (0.054 um) and rows (0.270 um)
proc mw_snap_x {x} {
  return [expr {0.054 * round($x / 0.054)}]
}

proc mw_snap_y {y} {
  return [expr {0.270 * round($y / 0.270)}]
}

# Place a macro at the nearest site and row
proc mw_place_on_grid {name x y orientation} {
  place_macro -macro_name $name -location [list [mw_snap_x $x] [mw_snap_y $y]] \
    -orientation $orientation
}
