rtl/bind/edy_np_track_chk.sv
rtl/bind/edy_cpl_rewrite_chk.sv
rtl/bind/edy_lock_chk.sv
rtl/bind/edy_atomic_chk.sv
rtl/bind/edy_np_record_chk.sv
