rtl/egress/edy_tx_pkg.sv
rtl/egress/edy_tx_rotate.sv
rtl/egress/edy_tx_credit.sv
rtl/egress/edy_tx_split.sv
rtl/egress/edy_tx_abort_queue.sv
rtl/egress/edy_tx_head.sv
rtl/egress/edy_tx_fetch.sv
rtl/egress/edy_tx_facts.sv
rtl/egress/edy_tx_pick.sv
rtl/egress/edy_tx_take.sv
rtl/egress/edy_tx_beat.sv
rtl/egress/edy_tx_sched.sv
rtl/egress/edy_tx_pack.sv
rtl/egress/edy_tx_arb.sv
rtl/egress/edy_lcq.sv
