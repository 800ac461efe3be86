rtl/bind/edy_ord_queue_chk.sv
