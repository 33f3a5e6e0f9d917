# slack and power per corner, and the worst setup paths at the slow corner, after the final extraction
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}
close $report

foreach corner $::env(CORNERS) {
  report_power -corner $corner > $::env(REPORTS_DIR)/6_power_$corner.rpt
}

report_checks -path_delay max -corner $::env(CORNER) -group_path_count 30 -endpoint_path_count 1 \
  -unique_paths_to_endpoint > $::env(REPORTS_DIR)/6_setup_paths.rpt
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -corner $corner -group_path_count 10 -endpoint_path_count 1 \
    > $::env(REPORTS_DIR)/6_hold_paths_$corner.rpt
}
