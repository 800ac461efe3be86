rtl/xlate/edy_xlate_pkg.sv
rtl/xlate/edy_xlate_state.sv
rtl/xlate/edy_xlate_lane.sv
rtl/xlate/edy_xlate.sv
