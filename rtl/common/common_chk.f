rtl/bind/edy_ram_sp_chk.sv
rtl/bind/edy_fifo_chk.sv
rtl/bind/edy_bank_queue_chk.sv
