# arrival of the built tree at the registers of clk at one corner, the mean of its earliest and latest
proc tree_arrival {corner file} {
  report_clock_latency -clock clk -corner $corner > $file
  set handle [open $file]
  set text [read $handle]
  close $handle
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $text -> early late]} {
    error "no clock latency at the registers in $file"
  }
  return [expr {($early + $late) / 2.0}]
}
