# times in ps
set clock_period 1876
set io_max [expr {0.2 * $clock_period}]
set io_min 40

create_clock -name clk -period $clock_period [get_ports clk]

# every port but the clock, with the partner's share of the cycle as the maximum
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset input only reaches the asynchronous clear of the reset synchronizer, whose two stages release
# the internal reset on the clock, so no timing check applies to it.
set_false_path -from [get_ports rst_n]
