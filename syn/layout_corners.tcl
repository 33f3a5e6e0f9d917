# Slack, power and worst paths per corner after the final extraction. Each corner is timed with the port clock
# at that corner's own tree arrival, early and late, so that setup and hold of every port are checked against a
# neighbour on the same tree at the same corner.
source [file join [file dirname [info script]] layout_clock.tcl]

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set arrival [tree_arrival $corner $::env(REPORTS_DIR)/6_clock_latency_$corner.rpt]
  set_clock_latency -source $arrival [get_clocks clk_ports]
  puts $report [format "corner %s port_latency %.2f" $corner $arrival]
  puts $report [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
  report_power -corner $corner > $::env(REPORTS_DIR)/6_power_$corner.rpt
  report_checks -path_delay max -corner $corner -group_path_count 30 -endpoint_path_count 1 \
    -unique_paths_to_endpoint > $::env(REPORTS_DIR)/6_setup_paths_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 10 -endpoint_path_count 1 \
    > $::env(REPORTS_DIR)/6_hold_paths_$corner.rpt
}
close $report
