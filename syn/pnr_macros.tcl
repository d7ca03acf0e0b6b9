# Macro floorplan of a RAM unit

source [file join [file dirname [info script]] pnr_macro_grid.tcl]

# The flow's macro placer packed the y buffer bank's macros against the core
# edge with their clock pins facing it, where the halos left no row for the
# clock buffers, and detailed placement after clock tree synthesis failed.
# The macros are therefore placed here in columns whose pin edges face each
# other across a channel that holds the unit's logic and clock buffers.
set channel_width 14.0
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr {2.0 * $halo_x}]
set gap_y [expr {2.0 * $halo_y}]

# Collect the macros in name order, so that slices and words line up
set macros [mw_macro_list]
set count [llength $macros]

# Size the array from the first macro and the core
lassign [mw_macro_size [lindex $macros 0 1]] width height
lassign [mw_core_box] core_lx core_ly core_w core_h
set rows [expr {int(($core_h - $gap_y) / ($height + $gap_y))}]
if {$rows < 1} {
  error "pnr: macro of $height um does not fit a core of $core_h um"
}
set columns [expr {($count + $rows - 1) / $rows}]
set columns [expr {$columns + $columns % 2}]
set pairs [expr {$columns / 2}]
set array_w [expr {$pairs * (2 * $width + $channel_width) + ($pairs - 1) * $gap_x}]
set array_h [expr {$rows * $height + ($rows - 1) * $gap_y}]
if {$array_w > $core_w - 2 * $gap_x} {
  error "pnr: $columns macro columns need $array_w um of a core of $core_w um"
}

# Centre the array on the core, on the placement grid
set origin_x [expr {$core_lx + [mw_snap_x [expr {($core_w - $array_w) / 2}]]}]
set origin_y [expr {$core_ly + [mw_snap_y [expr {($core_h - $array_h) / 2}]]}]

# Place each pair of columns, the left one mirrored so its pins face the channel
set index 0
foreach entry $macros {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set pair [expr {$column / 2}]
  set x [expr {$origin_x + $pair * (2 * $width + $channel_width + $gap_x)}]
  if {$column % 2} {
    set x [expr {$x + $width + $channel_width}]
    set orientation R0
  } else {
    set orientation MY
  }
  set y [expr {$origin_y + $row * ($height + $gap_y)}]
  mw_place_on_grid [lindex $entry 0] $x $y $orientation
  incr index
}
puts "pnr: placed $count macros in $rows rows and $columns columns"
