# Hold margin at the macro clock pins

# Sourced before and after the global routing step. The first call sets the
# hold uncertainty of every macro clock pin to MW_MACRO_HOLD_UNCERTAINTY for
# the repair that follows global routing, and the second call removes it
# before the step writes its constraints, so that detailed routing and
# sign-off see the design's SDC unchanged. A pin uncertainty replaces the
# clock's own value rather than adding to it.
source [file join [file dirname [info script]] pnr_macro_grid.tcl]

if {![info exists ::mw_macro_hold_pins]} {

  # Collect the clock pins of every macro
  set ::mw_macro_hold_pins {}
  foreach entry [mw_macro_list] {
    foreach pin [get_pins -of_objects [get_cells [lindex $entry 0]] -filter "direction == input"] {
      if {[get_property $pin is_clock]} {
        lappend ::mw_macro_hold_pins $pin
      }
    }
  }
  if {[llength $::mw_macro_hold_pins] == 0} {
    error "pnr: no macro clock pin to give a hold margin"
  }

  # Raise the hold uncertainty at those pins
  set pin_hold $::env(MW_MACRO_HOLD_UNCERTAINTY)
  set_clock_uncertainty -hold $pin_hold $::mw_macro_hold_pins
  puts "pnr: hold uncertainty $pin_hold ps at [llength $::mw_macro_hold_pins] macro clock pins"
} else {

  # Restore the clock's uncertainty
  unset_clock_uncertainty -hold $::mw_macro_hold_pins
  unset ::mw_macro_hold_pins
  puts "pnr: hold uncertainty of the macro clock pins restored"
}
