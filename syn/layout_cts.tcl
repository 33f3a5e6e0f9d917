# The neighbours' registers sit on a tree like this block's own, so the port clock takes the arrival of the
# built tree at the registers, the slow corner's as the late latency and the fast corner's as the early one.
# Inputs are then timed at each corner's own arrival. Outputs capture on the other figure, so their checks
# are pessimistic by the difference of the two trees.
proc tree_arrival {corner} {
  set file $::env(REPORTS_DIR)/4_clock_latency_$corner.rpt
  report_clock_latency -clock clk -corner $corner > $file
  set handle [open $file]
  set text [read $handle]
  close $handle
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $text -> early late]} {
    error "no clock latency at the registers in $file"
  }
  return [expr {($early + $late) / 2.0}]
}

set setup_arrival [tree_arrival WC]
set hold_arrival [tree_arrival BC]
puts "port clock latency: $setup_arrival ps for setup (WC), $hold_arrival ps for hold (BC)"
set_clock_latency -source -max $setup_arrival [get_clocks clk_ports]
set_clock_latency -source -min $hold_arrival [get_clocks clk_ports]

# repair against the port clock as it now stands
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
