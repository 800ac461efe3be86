# Timing constraints of edy_ntb at 533 MHz
# ASAP7 libraries count time in picoseconds.

# Clock, with 50 ps of setup uncertainty for jitter and skew. Hold compares
# launch and capture on the same edge, where period jitter does not count, so
# hold keeps only 15 ps for skew that the tree's timing does not see.
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]

# Reference of the port delays
# The controllers' flops hang on the same clock tree as ours. Synthesis has
# no tree, so there the port delays refer to a virtual copy of clk. The
# layout sets PORTS_ON_TREE, and the delays then count from the clock's
# arrival at one of our own registers, at each corner. A virtual clock has
# one latency for all corners, so the slow corner's hold checks took the fast
# corner's tree, about 250 ps earlier, and every input needed that much in
# hold buffers.
if {[info exists ::env(PORTS_ON_TREE)]} {
  set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
  set port_clock [list -clock clk -reference_pin $reference_pin]
} else {
  create_clock -name clk_ctl -period $clk_period
  set_clock_uncertainty -setup 50 [get_clocks clk_ctl]
  set_clock_uncertainty -hold 15 [get_clocks clk_ctl]
  set port_clock [list -clock clk_ctl]
}

# Controller ports
# Both controllers launch and capture on the same clock from flops next to
# the block, so we leave them 30% of the period for their own logic and the
# route (563 ps). The earliest input change is a fast clock-to-q of 25 ps,
# and the controllers' capture flops need 20 ps of hold.
set io_max [expr {0.3 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max {*}$port_clock $data_inputs
set_input_delay -min 25 {*}$port_clock $data_inputs
set_output_delay -max $io_max {*}$port_clock [all_outputs]
set_output_delay -min -20 {*}$port_clock [all_outputs]

# Reset
# The reset net is buffered at placement. Until then we time data pins only,
# and recovery and removal are checked on the placed design.
if {![info exists ::env(RESET_TREE_BUILT)]} {
  set_false_path -from [get_ports rst_n]
}
