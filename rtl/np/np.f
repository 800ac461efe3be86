rtl/pkg/edy_pkg.sv
rtl/np/edy_np_pkg.sv
rtl/np/edy_np_pick.sv
rtl/np/edy_np_fifo2.sv
rtl/np/edy_np_buf2.sv
rtl/np/edy_np_split.sv
rtl/np/edy_np_match.sv
rtl/np/edy_np_timer.sv
rtl/np/edy_np_record.sv
rtl/np/edy_np_serve.sv
rtl/np/edy_np_log.sv
rtl/np/edy_np_inflight.sv
rtl/np/edy_np_track.sv
rtl/np/edy_atomic_cplq.sv
rtl/np/edy_atomic.sv
rtl/np/edy_np_shift_fifo.sv
rtl/np/edy_cpl_rows.sv
rtl/np/edy_cpl_abort.sv
rtl/np/edy_cpl_rewrite.sv
rtl/np/edy_np_path.sv
rtl/np/edy_lock_buf.sv
rtl/np/edy_lock_in.sv
rtl/np/edy_lock_park.sv
rtl/np/edy_lock.sv
