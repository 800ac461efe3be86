# Unbounded, k-induction of depth 7: translated range at 2 windows and 16 lookup segments
[options]
mode prove
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang edy_pkg.sv edy_xlate_pkg.sv edy_xlate_state.sv edy_xlate_lane.sv edy_xlate.sv edy_xlate_range_chk.sv edy_xlate_formal.sv --top edy_xlate_formal
prep -top edy_xlate_formal

[files]
../../../../rtl/pkg/edy_pkg.sv
../../../../rtl/xlate/edy_xlate_pkg.sv
../../../../rtl/xlate/edy_xlate_state.sv
../../../../rtl/xlate/edy_xlate_lane.sv
../../../../rtl/xlate/edy_xlate.sv
edy_xlate_range_chk.sv
edy_xlate_formal.sv
