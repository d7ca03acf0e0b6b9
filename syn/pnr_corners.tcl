# Slack of each corner after the final report

# Write one summary line per corner for pnr_report.py
set report_name $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_name w]
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws_ps %.1f hold_ws_ps %.1f setup_tns_ps %.1f hold_tns_ps %.1f" \
    $corner \
    [worst_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] \
    [total_negative_slack -max -corner $corner] \
    [total_negative_slack -min -corner $corner]]
}

# Check that every instance, each macro included, reaches both supply grids
# The check stops with an error on an unconnected net, which is caught here so
# that the summary records it and pnr_report.py fails the run.
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} message]} {
    puts "pnr: power grid $net: $message"
    puts $report "power_grid $net unconnected"
  } else {
    puts $report "power_grid $net connected"
  }
}
close $report
puts "pnr: wrote $report_name"

# Write the worst setup and hold paths of each corner
set paths_name $::env(REPORTS_DIR)/6_corner_paths.rpt
file delete $paths_name
foreach corner $::env(CORNERS) {
  foreach path_delay {max min} {
    report_checks -scenes $corner -path_delay $path_delay -group_path_count 5 \
      -fields {slew cap fanout} -format full_clock_expanded -digits 1 >> $paths_name
  }
}
puts "pnr: wrote $paths_name"
