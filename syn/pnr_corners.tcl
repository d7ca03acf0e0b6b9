# Slack of each corner after the final report, for pnr_report.py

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
close $report
puts "pnr: wrote $report_name"
