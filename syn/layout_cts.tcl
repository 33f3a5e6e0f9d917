# The neighbours' registers sit on a tree like this block's own, so the port clock takes the arrival of the
# built tree at the registers, the slow corner's as the late latency and the fast corner's as the early one.
# One set of constraints times both corners here, so the repair sees the checks that capture on the other
# corner's figure as tighter than they are. The final report times each corner on its own arrival
# (layout_corners.tcl).
source [file join [file dirname [info script]] layout_clock.tcl]

set setup_arrival [tree_arrival WC $::env(REPORTS_DIR)/4_clock_latency_WC.rpt]
set hold_arrival [tree_arrival BC $::env(REPORTS_DIR)/4_clock_latency_BC.rpt]
puts "port clock latency: $setup_arrival ps for setup (WC), $hold_arrival ps for hold (BC)"
set_clock_latency -source -max $setup_arrival [get_clocks clk_ports]
set_clock_latency -source -min $hold_arrival [get_clocks clk_ports]

# repair against the port clock as it now stands
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
