# Unbounded: the posted bound of tx_sched with aborts arriving on the abort path
[options]
mode prove

[engines]
abc pdr
abc pdr -l

[script]
read_slang edy_pkg.sv edy_tx_pkg.sv edy_tx_split.sv edy_tx_facts.sv edy_tx_pick.sv edy_tx_take.sv edy_tx_beat.sv edy_tx_sched.sv edy_tx_posted_chk.sv edy_tx_sched_formal.sv -G FREE_ABORTS=1 --top edy_tx_sched_formal
prep -top edy_tx_sched_formal

[files]
../../../../rtl/pkg/edy_pkg.sv
../../../../rtl/egress/edy_tx_pkg.sv
../../../../rtl/egress/edy_tx_split.sv
../../../../rtl/egress/edy_tx_facts.sv
../../../../rtl/egress/edy_tx_pick.sv
../../../../rtl/egress/edy_tx_take.sv
../../../../rtl/egress/edy_tx_beat.sv
../../../../rtl/egress/edy_tx_sched.sv
edy_tx_posted_chk.sv
edy_tx_sched_formal.sv
