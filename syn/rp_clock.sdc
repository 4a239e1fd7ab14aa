# =============================================================================
# rp_clock.sdc : one 360 MHz clock, port delays from it
# =============================================================================

set clk_period 2778
set clk_port   clk_i

create_clock -name core_clk -period $clk_period [get_ports $clk_port]

# Every port of a unit meets a register of a neighbouring unit on the same
# clock tree, so the port delays are given on a virtual clock that layout
# keeps at the tree's arrival at the registers. On core_clk they would count
# from the clock port, and each input would miss hold by the tree's insertion
# delay.
create_clock -name io_clk -period $clk_period

# ports: a third of the period outside the block, both ways
set io_max [expr {$clk_period * 0.33}]
set io_min [expr {$clk_period * 0.05}]
set data_in  [lsearch -inline -all -not -exact [all_inputs] [get_ports $clk_port]]
set_input_delay  -max $io_max -clock io_clk $data_in
set_input_delay  -min $io_min -clock io_clk $data_in
set_output_delay -max $io_max -clock io_clk [all_outputs]
set_output_delay -min $io_min -clock io_clk [all_outputs]

# rst_ni is asynchronous to the registers it clears
set_false_path -from [get_ports rst_ni]
