# Timing constraints of edy_ntb at 533 MHz
# ASAP7 libraries count time in picoseconds.

# Clock, with 50 ps of setup uncertainty for jitter and skew. Hold compares
# launch and capture on the same edge, where period jitter does not count, so
# hold keeps only 15 ps for skew that the tree's timing does not see.
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# The controllers' flops hang on the same clock tree as ours, so their port
# delays refer to a virtual copy of clk that the layout gives the latency of
# the tree. Without it every input would need the whole tree's delay in hold
# buffers.
create_clock -name clk_ctl -period $clk_period
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ctl}]
set_clock_uncertainty -hold 15 [get_clocks {clk clk_ctl}]

# Controller ports
# Both controllers launch and capture on the same clock from flops next to
# the block, so we leave them 30% of the period for their own logic and the
# route (563 ps). The earliest input change is a fast clock-to-q of 25 ps,
# and the controllers' capture flops need 20 ps of hold.
set io_max [expr {0.3 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk_ctl $data_inputs
set_input_delay -min 25 -clock clk_ctl $data_inputs
set_output_delay -max $io_max -clock clk_ctl [all_outputs]
set_output_delay -min -20 -clock clk_ctl [all_outputs]

# Reset
# The reset net is buffered at placement. Until then we time data pins only,
# and recovery and removal are checked on the placed design.
if {![info exists ::env(RESET_TREE_BUILT)]} {
  set_false_path -from [get_ports rst_n]
}
