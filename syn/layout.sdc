# times in ps
set clock_period 1876

create_clock -name clk -period $clock_period [get_ports clk]

# The neighbours are clocked from a balanced tree like this block's own, so the port delays count from a
# virtual clock of the same period. It is ideal until the tree is built, and then takes the tree's arrival at
# each corner as its source latency (layout_cts.tcl).
create_clock -name clk_ports -period $clock_period

# The block leaves a fifth of the cycle to its neighbours on each side, and a unit laid out alone keeps that
# figure on the ports that are wired straight to ports of the block. Between units, each side gets 40 % of the
# cycle. That is more than most paths between units take in the whole block, whose timing checks them whole
# (synthesis and the layout of the reduced build).
set whole_block [expr {[llength [get_cells -quiet *u_rst_sync*]] > 0}]
set block_max [expr {0.2 * $clock_period}]
set unit_max [expr {0.4 * $clock_period}]
set io_min 40

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$whole_block ? $block_max : $unit_max}] -clock clk_ports $data_inputs
set_input_delay -min $io_min -clock clk_ports $data_inputs
set_output_delay -max [expr {$whole_block ? $block_max : $unit_max}] -clock clk_ports [all_outputs]
set_output_delay -min $io_min -clock clk_ports [all_outputs]

# ports of the block by their names in the engine port, host, memory and register units
set block_patterns {eng_req* eng_rsp* hreq* hrsp* srsp srsp_valid srsp_ready axi_* psel penable pwrite paddr pwdata
  pstrb pprot prdata pready pslverr irq}
# the snoop ports of the host unit are the block's, while the port unit uses the same names towards the host unit
if {[llength [get_ports -quiet hreq_valid]]} {
  lappend block_patterns snp snp_valid snp_ready
}
set block_inputs [get_ports -quiet $block_patterns -filter "direction == input"]
set block_outputs [get_ports -quiet $block_patterns -filter "direction == output"]
if {!$whole_block && [llength $block_inputs]} {
  set_input_delay -max $block_max -clock clk_ports $block_inputs
}
if {!$whole_block && [llength $block_outputs]} {
  set_output_delay -max $block_max -clock clk_ports $block_outputs
}

# Some wires between units are short on one side: they leave a register, or reach a register or macro pin
# through a select at most. The short side is held to a fifth of the cycle, by a delay of 80 % on its own
# port, and the unit on the long side gets the same wire at the block's 20 %. Both units are laid out with
# these figures, so the two sides of each such wire add up to one cycle. The names hold for both units, and
# the direction of the port tells the sides apart.
set short_max [expr {0.8 * $clock_period}]
# leave a register of the sending unit: the fill booking of the MSHR file, and the bank command, the miss and
# the T1 operation of the tag pipe that the victim buffer and the wait buffers match a cycle ahead
set short_at_sender {fill_book fill_book_valid bank_cmd bank_cmd_valid miss miss_valid vb_look_t1_line wo_t1_valid
  wo_t1_op}
# reach a register or macro pin of the receiving unit: the pick and tag RAM read into the tag pipe, and the
# bias table read address into the memory unit
set short_at_receiver {pick_valid pick_op lookup_enable lookup_set bias_line}
if {!$whole_block} {
  foreach name $short_at_sender {
    set outputs [get_ports -quiet $name -filter "direction == output"]
    set inputs [get_ports -quiet $name -filter "direction == input"]
    if {[llength $outputs]} {
      set_output_delay -max $short_max -clock clk_ports $outputs
    }
    if {[llength $inputs]} {
      set_input_delay -max $block_max -clock clk_ports $inputs
    }
  }
  foreach name $short_at_receiver {
    set inputs [get_ports -quiet $name -filter "direction == input"]
    set outputs [get_ports -quiet $name -filter "direction == output"]
    if {[llength $inputs]} {
      set_input_delay -max $short_max -clock clk_ports $inputs
    }
    if {[llength $outputs]} {
      set_output_delay -max $block_max -clock clk_ports $outputs
    }
  }
}

# The block's reset input, and the input of the reset synchronizer laid out alone, reach only the asynchronous
# clear of the synchronizer, whose two stages release the reset on the clock, so no timing check applies to
# them. In every other unit the reset comes straight from the last synchronizer stage with no logic between,
# so it is timed with a tenth of the cycle as its maximum delay and the rest is left to its buffer tree.
if {!$whole_block && [llength [get_ports -quiet rst_n]]} {
  set_input_delay -max [expr {0.1 * $clock_period}] -clock clk_ports [get_ports rst_n]
}
if {[llength [get_ports -quiet rst_n_in]]} {
  set_false_path -from [get_ports rst_n_in]
}
if {$whole_block} {
  set_false_path -from [get_ports rst_n]
}
