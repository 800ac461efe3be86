rtl/bind/edy_bank_queue_chk.sv
rtl/bind/edy_cpl_rewrite_chk.sv
rtl/bind/edy_doorbell_chk.sv
rtl/bind/edy_err_chk.sv
rtl/bind/edy_fifo_chk.sv
rtl/bind/edy_lcq_chk.sv
rtl/bind/edy_local_post_split_chk.sv
rtl/bind/edy_np_track_chk.sv
rtl/bind/edy_np_record_chk.sv
rtl/bind/edy_ord_queue_chk.sv
rtl/bind/edy_ram_sp_chk.sv
rtl/bind/edy_regfile_chk.sv
rtl/bind/edy_rx_parse_chk.sv
rtl/bind/edy_sync_bank_chk.sv
rtl/bind/edy_sync_mem_chk.sv
rtl/bind/edy_sync_queue2_chk.sv
rtl/bind/edy_tx_arb_chk.sv
rtl/bind/edy_xlate_chk.sv
rtl/bind/edy_lock_chk.sv
rtl/bind/edy_atomic_chk.sv
rtl/bind/edy_ntb_chk.sv
