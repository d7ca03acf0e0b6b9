# Macro floorplan of the sequencer

# The flow's macro placer put the table store's register files against the
# core edge among the unit's ports. They are placed here instead in two
# columns at the centre of the core, with their pin edges facing each other
# across a channel for the beat bus, so that every edge is left to the ports.
# The unit has 3,778 ports, and keeping them off the edge beside a column of
# macros backed onto it left too few pin positions.
set channel_width 20.0
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_y [expr {2.0 * $halo_y}]
set site_w 0.054
set row_h 0.270

# Collect the macros in name order
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
set count [llength $macros]
if {$count == 0} {
  error "pnr: no macro to place"
}

# Size the columns from the first macro and the core
set master [[lindex $macros 0 1] getMaster]
set dbu [$block getDbUnitsPerMicron]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_w [expr {double([$core xMax] - [$core xMin]) / $dbu}]
set core_h [expr {double([$core yMax] - [$core yMin]) / $dbu}]
set rows [expr {($count + 1) / 2}]
set column_h [expr {$rows * $height + ($rows - 1) * $gap_y}]
if {$column_h > $core_h - 2 * $gap_y} {
  error "pnr: $rows macros of $height um do not fit a core of $core_h um"
}

# Centre the columns and their channel on the core
set array_w [expr {2 * $width + $channel_width}]
set left_x [expr {$core_lx + ($core_w - $array_w) / 2}]
set right_x [expr {$left_x + $width + $channel_width}]
set origin_y [expr {$core_ly + ($core_h - $column_h) / 2}]

# Place the left column mirrored, so that both pin edges face the centre
set index 0
foreach entry $macros {
  set row [expr {$index % $rows}]
  if {$index < $rows} {
    set x $left_x
    set orientation MY
  } else {
    set x $right_x
    set orientation R0
  }
  set y [expr {$origin_y + $row * ($height + $gap_y)}]
  set x [expr {$site_w * round($x / $site_w)}]
  set y [expr {$row_h * round($y / $row_h)}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
  incr index
}
puts "pnr: placed $count macros in two columns of $rows across a $channel_width um channel"
