rtl/bind/edy_np_track_chk.sv
rtl/bind/edy_cpl_rewrite_chk.sv
