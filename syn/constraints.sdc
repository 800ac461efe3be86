# Timing constraints of edy_ntb and of each of its units at 533 MHz
# ASAP7 libraries count time in picoseconds.

# Clock, with 50 ps of setup uncertainty for jitter and skew. Hold compares
# launch and capture on the same edge, where period jitter does not count, so
# hold keeps only 15 ps for skew that the tree's timing does not see.
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]

# Reference of the port delays
# The controllers' flops and those of the neighbouring units hang on the same
# clock tree as ours. Synthesis has no tree, so there the port delays refer to
# a virtual copy of clk. The layout sets PORTS_ON_TREE, and the delays then
# count from the clock's arrival at one of our own registers, at each corner.
# A virtual clock has one latency for all corners, so the slow corner's hold
# checks took the fast corner's tree, about 250 ps earlier, and every input
# needed that much in hold buffers.
if {[info exists ::env(PORTS_ON_TREE)]} {
  set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
  set port_clock [list -clock clk -reference_pin $reference_pin]
} else {
  create_clock -name clk_ctl -period $clk_period
  set_clock_uncertainty -setup 50 [get_clocks clk_ctl]
  set_clock_uncertainty -hold 15 [get_clocks clk_ctl]
  set port_clock [list -clock clk_ctl]
}

# Budgets, as shares of the period
# A controller port leaves 30% to the controller's own logic and the route.
# A signal between two units has one period for the driver's logic, the route
# and the receiver's logic. The route allowance covers the repeated wire
# between two units, the skew between their trees and the few gates that the
# request path puts between its sub-units. The side of a signal that only
# leaves or enters a flop gets 15%, a register's clock-to-output or setup and
# the buffering of a wide fan-out.
set controller_share 0.30
set route_share 0.10
set flop_share 0.15

# Interfaces between units
# Each row gives the driver's share, the driver's output ports and the
# receivers' input ports, which may be named otherwise (oq_seq_count arrives
# as oq_tx_seq_count). A signal that leaves a flop (leaves) gives the driver
# the flop share, one that enters a flop (enters) gives it to the receiver,
# and a number is the driver's share in percent where both sides have logic.
# The local posted split is a unit of its own, so a signal through it crosses
# two interfaces.
set interfaces {}
proc interface {share outputs inputs} {
  lappend ::interfaces [list $share $outputs $inputs]
}

# Ingress and translation
interface leaves {rxp_xl_slot} {rxp_xl_slot}
interface leaves {rxp_err_evt} {rxp_err_evt}
interface leaves {xl_oq_slot} {xl_oq_slot xl_trk_slot xl_rw_slot}
interface leaves {xl_oq_steer} {xl_oq_steer}
interface enters {xl_err_evt} {xl_err_evt}
interface leaves {xl_regs_rdata} {xl_regs_rdata}

# Register file
interface leaves {regs_xl_req} {regs_xl_req}
interface leaves {regs_err_req} {regs_err_req}
interface leaves {regs_db_req} {regs_db_req}
interface leaves {regs_trk_req} {regs_trk_req}
interface leaves {regs_trk_timeout_us} {regs_trk_timeout_us}
interface leaves {regs_lcq_rd_data regs_lcq_rd_valid} {regs_lcq_rd_data regs_lcq_rd_valid}
interface leaves {regs_oq_post_done} {regs_split_post_done}
interface leaves {regs_oq_post_ready} {regs_split_post_ready}
interface leaves {regs_oq_row_pop} {regs_split_row_pop}
interface leaves {db_regs_rdata} {db_regs_rdata}
interface leaves {err_regs_rdata} {err_regs_rdata}
interface leaves {trk_regs_rdata} {trk_regs_rdata}

# Error unit
interface leaves {err_down} {err_rw_req_down err_xl_far_down err_oq_far_down err_tx_down err_tx_far_down err_lcq_down err_trk_req_down err_trk_cpl_down err_lck_far_down err_lck_req_down err_atm_req_down err_atm_cpl_down err_db_down err_regs_down}
interface leaves {err_msix_req} {err_db_msix_req}
interface leaves {oq_err_flush_done} {oq_err_flush_done}
interface leaves {lcq_err_flush_done} {lcq_err_flush_done}
interface leaves {trk_err_flush_done} {trk_err_flush_done}
interface leaves {rw_err_flush_done} {rw_err_flush_done}
interface leaves {tx_rw_idle} {tx_rw_idle}
interface 20 {tx_err_idle} {tx_err_idle}

# Sequence numbers
interface leaves {oq_seq_count} {oq_tx_seq_count oq_lcq_seq_count oqx_trk_seq_count oqy_rw_seq_count oqy_trk_seq_count oq_db_seq_count}
interface leaves {oq_tx_seq_next oq_tx_seq_after} {oq_tx_seq_next oq_tx_seq_after}
interface leaves {oq_atm_seq} {oq_atm_seq}
interface 35 {atm_oq_seq_take} {atm_oq_seq_take}

# Crossing posted
interface leaves {oq_tx_post_hdr} {oq_tx_post_hdr}
interface 35 {oq_tx_post_valid} {oq_tx_post_valid}
interface enters {oq_tx_row oq_tx_row_last} {oq_tx_row oq_tx_row_last}
interface 65 {oq_tx_row_valid} {oq_tx_row_valid}
interface enters {oq_tx_row_tlp_done oq_tx_row_tlp_bad oq_tx_row_next_bad} {oq_tx_row_tlp_done oq_tx_row_tlp_bad oq_tx_row_next_bad}
interface leaves {tx_oq_post_ready tx_oq_row_pop} {tx_oq_post_ready tx_oq_row_pop}

# Non-posted
interface leaves {oq_trk_np oq_trk_np_enq} {oq_lck_np oq_trk_np oq_lck_np_enq oq_trk_np_enq}
interface leaves {oq_trk_np_valid} {oq_lck_np_valid oq_trk_np_valid}
interface leaves {lck_oq_np_ready trk_oq_np_ready} {trk_oq_np_ready}
interface leaves {oq_trk_inflight_inc oq_trk_inflight_win} {oq_trk_inflight_inc oq_trk_inflight_win}
interface leaves {trk_oq_np_hold} {trk_oq_np_hold}
interface leaves {oq_lcq_np oq_lcq_np_enq} {oq_lcq_np oq_lcq_np_enq}
interface leaves {oq_lcq_np_valid} {oq_lcq_np_valid}
interface 40 {lcq_oq_np_ready} {lcq_oq_np_ready}
interface leaves {trk_oq_age_tick} {trk_oq_age_tick trk_lck_age_tick age_tick}

# Local posted split
interface leaves {oq_regs_post} {oq_split_post}
interface leaves {oq_regs_post_valid} {oq_split_post_valid}
interface 55 {oq_regs_row_valid} {oq_split_row_valid}
interface 55 {oq_regs_row oq_regs_row_last} {oq_split_row oq_split_row_last}
interface 35 {split_regs_post} {oq_regs_post}
interface 75 {split_regs_post_valid split_regs_row_valid} {oq_regs_post_valid oq_regs_row_valid}
interface 75 {split_regs_row split_regs_row_last} {oq_regs_row oq_regs_row_last}
interface 35 {split_sync_post} {split_sync_post}
interface 75 {split_sync_valid} {split_sync_valid}
interface 75 {split_sync_row split_sync_last} {split_sync_row split_sync_last}
interface 55 {split_oq_post_ready} {regs_oq_post_ready}
interface 55 {split_oq_row_pop} {regs_oq_row_pop}
interface 35 {split_oq_post_done} {regs_oq_post_done}
interface 35 {sync_split_pop} {sync_split_pop}
interface leaves {sync_split_done} {sync_split_done}

# Local completer
interface leaves {lcq_regs_rd_addr lcq_regs_rd_wide} {lcq_regs_rd_addr lcq_regs_rd_wide}
interface 50 {lcq_regs_rd_valid} {lcq_regs_rd_valid}
interface 50 {lcq_sync_access lcq_sync_valid} {lcq_sync_access lcq_sync_valid}
interface 15 {sync_lcq_ready} {sync_lcq_ready}
interface leaves {sync_lcq_rd_row sync_lcq_rd_valid} {sync_lcq_rd_row sync_lcq_rd_valid}
interface 40 {lcq_tx_cpl lcq_tx_cpl_valid} {lcq_tx_cpl lcq_tx_cpl_valid}
interface enters {lcq_tx_row} {lcq_tx_row}
interface 65 {lcq_tx_row_valid} {lcq_tx_row_valid}
interface leaves {tx_lcq_cpl_ready tx_lcq_row_pop} {tx_lcq_cpl_ready tx_lcq_row_pop}
interface leaves {tx_lcq_idle} {tx_lcq_idle}

# Egress
interface leaves {tx_posted_sent} {tx_atm_posted_sent tx_trk_posted_sent tx_db_posted_sent}
interface 40 {trk_tx_np trk_tx_np_valid} {trk_tx_np trk_tx_np_valid}
interface leaves {tx_trk_np_ready} {tx_trk_np_ready}
interface 35 {atm_tx_post_valid} {atm_tx_post_valid}
interface 35 {atm_tx_post_hdr} {atm_tx_post_hdr}
interface leaves {atm_tx_post_row} {atm_tx_post_row}
interface leaves {tx_atm_post_ready} {tx_atm_post_ready}
interface leaves {rw_tx_cpl rw_tx_cpl_valid} {rw_tx_cpl rw_tx_cpl_valid}
interface leaves {rw_tx_row rw_tx_row_valid} {rw_tx_row rw_tx_row_valid}
interface leaves {rw_tx_abort rw_tx_abort_valid} {rw_tx_abort rw_tx_abort_valid}
interface leaves {tx_rw_cpl_ready tx_rw_row_pop tx_rw_abort_ready} {tx_rw_cpl_ready tx_rw_row_pop tx_rw_abort_ready}
interface leaves {trk_err_evt} {trk_err_evt}

# Inside the request path
# The sub-units read the configuration from the request path's own registers
interface leaves {} {cfg_trk_cpl cfg_rw_req cfg_atm_bdf}
interface leaves {lck_trk_np lck_trk_np_valid} {lck_trk_np lck_trk_np_valid lck_atm lck_atm_valid}
interface 35 {trk_lck_np_ready} {trk_lck_np_ready}
interface 25 {atm_lck_ready} {trk_lck_np_ready}
interface leaves {trk_lck_rel_valid trk_lck_rel_idx} {rel_lck_valid rel_lck_idx}
interface leaves {atm_lck_rel_valid atm_lck_rel_idx} {rel_lck_valid rel_lck_idx}
interface leaves {lck_flush_done} {}
interface leaves {atm_flush_done} {}
interface leaves {atm_trk_rd atm_trk_rd_valid} {atm_trk_rd atm_trk_rd_valid}
interface 15 {trk_atm_rd_ready} {trk_atm_rd_ready}
interface leaves {trk_atm_end} {trk_atm_end}
interface leaves {atm_trk_done atm_trk_done_lut atm_trk_log} {atm_trk_done atm_trk_done_lut atm_trk_log}
interface leaves {atm_trk_done_win} {atm_trk_done_win}
interface leaves {atm_trk_log_rec} {atm_trk_log_rec}
interface leaves {trk_atm_log_ok} {trk_atm_log_ok}
interface leaves {trk_rw_wr} {trk_rw_wr}
interface enters {trk_rw_cmd trk_rw_cmd_valid} {trk_rw_cmd trk_rw_cmd_valid}
interface leaves {rw_trk_cmd_ready rw_trk_rows_read} {rw_trk_cmd_ready rw_trk_rows_read}
interface enters {trk_rw_abort trk_rw_abort_valid} {trk_rw_abort trk_rw_abort_valid}
interface leaves {rw_trk_abort_ready} {rw_trk_abort_ready}
interface leaves {rw_atm_data rw_atm_data_valid} {rw_atm_data rw_atm_data_valid}
interface leaves {atm_rw_cpl} {atm_rw_cpl}
interface leaves {atm_rw_cpl_valid} {atm_rw_cpl_valid}
interface leaves {rw_atm_cpl_ready} {rw_atm_cpl_ready}

# Driver's share of each port
# A port that two rows name keeps the driver's largest share as an input and
# the smallest as an output, so that it is timed against its worst neighbour.
foreach row $interfaces {
  lassign $row share outputs inputs
  switch -- $share {
    leaves { set driver $flop_share }
    enters { set driver [expr {1.0 - $route_share - $flop_share}] }
    default { set driver [expr {$share / 100.0}] }
  }
  foreach name $outputs {
    if {![info exists output_share($name)] || $driver < $output_share($name)} {
      set output_share($name) $driver
    }
  }
  foreach name $inputs {
    if {![info exists input_share($name)] || $driver > $input_share($name)} {
      set input_share($name) $driver
    }
  }
}

# Controller ports of the top level and of the units that connect to them
set controller_ports {ctla_edy_* ctlb_edy_* edy_ctla_* edy_ctlb_* ctl_* *_ctl_* cfg_* rst_n}

proc port_base_name {port} {
  regsub {\[.*$} [get_full_name $port] {} name
  return $name
}

proc is_controller_port {name} {
  foreach pattern $::controller_ports {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

# Maximum delays by port
# An input arrives after the driver's share and the route, and an output
# leaves the receiver the rest of the period after the route. A port that no
# row names and that is not a controller port gets the controller's budget
# and a message, so that a new interface is seen.
set data_inputs [all_inputs -no_clocks]
set unit_inputs {}
set unit_outputs {}
set controller_outputs {}
foreach port $data_inputs {
  set name [port_base_name $port]
  if {[info exists input_share($name)]} {
    set delay [expr {round(($input_share($name) + $route_share) * $clk_period)}]
    lappend unit_inputs $port
  } else {
    if {![is_controller_port $name] && ![info exists unnamed($name)]} {
      puts "constraints: input $name has no interface row, timed as a controller port"
      set unnamed($name) 1
    }
    set delay [expr {round($controller_share * $clk_period)}]
  }
  lappend inputs_by_delay($delay) $port
}
foreach port [all_outputs] {
  set name [port_base_name $port]
  if {[info exists output_share($name)]} {
    set delay [expr {round((1.0 - $output_share($name)) * $clk_period)}]
    lappend unit_outputs $port
  } else {
    if {![is_controller_port $name] && ![info exists unnamed($name)]} {
      puts "constraints: output $name has no interface row, timed as a controller port"
      set unnamed($name) 1
    }
    set delay [expr {round($controller_share * $clk_period)}]
    lappend controller_outputs $port
  }
  lappend outputs_by_delay($delay) $port
}
foreach delay [array names inputs_by_delay] {
  set_input_delay -max $delay {*}$port_clock $inputs_by_delay($delay)
}
foreach delay [array names outputs_by_delay] {
  set_output_delay -max $delay {*}$port_clock $outputs_by_delay($delay)
}

# Minimum delays
# The fastest path that can reach any port starts at a register, whose
# clock-to-output at the fast corner is about 30 ps, so every input may change
# 25 ps after the edge. A unit's output must not change before that either:
# -10 ps with the 15 ps of hold uncertainty asks for exactly 25 ps. The
# controllers' capture flops need 20 ps of hold.
set_input_delay -min 25 {*}$port_clock $data_inputs
if {[llength $unit_outputs]} {
  set_output_delay -min -10 {*}$port_clock $unit_outputs
}
if {[llength $controller_outputs]} {
  set_output_delay -min -20 {*}$port_clock $controller_outputs
}

# Hold of pass-through bits
# A unit input that reaches a unit output without a flop already changes no
# earlier than the 25 ps its own driver was held to, so the receiver's rule is
# met and the path is left out of hold. Paths into and out of flops keep their
# hold checks. An empty list would widen the exception to every path, hence
# the guard.
if {[llength $unit_inputs] && [llength $unit_outputs]} {
  set_false_path -hold -from $unit_inputs -to $unit_outputs
}

# Reset
# The reset net is buffered at placement. Until then we time data pins only,
# and recovery and removal are checked on the placed design.
if {![info exists ::env(RESET_TREE_BUILT)]} {
  set_false_path -from [get_ports rst_n]
}
