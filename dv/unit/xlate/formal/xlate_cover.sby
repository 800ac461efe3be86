# Cover, depth 8: crossing TLPs leave through a window and through a lookup segment
[options]
mode cover
depth 8

[engines]
smtbmc yices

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
