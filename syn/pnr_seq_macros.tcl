# Macro floorplan of the sequencer

source [file join [file dirname [info script]] pnr_macro_grid.tcl]

# The flow's macro placer put the table store's register files against the
# core edge among the unit's ports. They are placed here instead in two
# columns at the centre of the core, with their pin edges facing each other
# across a channel for the beat bus, so that every edge is left to the ports.
# The unit has 3,778 ports, and keeping them off the edge beside a column of
# macros backed onto it left too few pin positions.
set channel_width 20.0
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_y [expr {2.0 * $halo_y}]

# Collect the macros in name order
set macros [mw_macro_list]
set count [llength $macros]

# Size the columns from the first macro and the core
lassign [mw_macro_size [lindex $macros 0 1]] width height
lassign [mw_core_box] core_lx core_ly core_w core_h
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
  mw_place_on_grid [lindex $entry 0] $x $y $orientation
  incr index
}
puts "pnr: placed $count macros in two columns of $rows across a $channel_width um channel"
