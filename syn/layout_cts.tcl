# The clock tree reaches most registers about 700 ps after the clock port (tree of the 50 % floorplan), and
# the neighbours' registers sit on the same balanced tree, so the port clock takes that arrival from here on.
set_clock_latency -source 700 [get_clocks clk_ports]
