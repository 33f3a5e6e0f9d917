# times in ps
set clock_period 1876
set io_max [expr {0.2 * $clock_period}]
set io_min 40

create_clock -name clk -period $clock_period [get_ports clk]

# The neighbours are clocked from the same balanced tree as this block, so the port delays count from a
# virtual clock of the same period. It is ideal like the block's own clock until the tree is built, and then
# takes the tree's arrival as its source latency (layout_cts.tcl). Counted from the ideal edge instead, every
# output would lose the tree's insertion delay and every input would need that much hold padding.
create_clock -name clk_ports -period $clock_period

# every port but the clock, with the neighbour's share of the cycle as the maximum
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk_ports $data_inputs
set_input_delay -min $io_min -clock clk_ports $data_inputs
set_output_delay -max $io_max -clock clk_ports [all_outputs]
set_output_delay -min $io_min -clock clk_ports [all_outputs]

# The reset input only reaches the asynchronous clear of the reset synchronizer, whose two stages release
# the internal reset on the clock, so no timing check applies to it.
set_false_path -from [get_ports rst_n]
