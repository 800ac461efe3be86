rtl/bind/edy_xlate_chk.sv
