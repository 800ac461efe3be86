rtl/ordq/edy_oq_pkg.sv
rtl/ordq/edy_oq_counter.sv
rtl/ordq/edy_oq_credit.sv
rtl/ordq/edy_oq_np_queue.sv
rtl/ordq/edy_oq_post_fifo.sv
rtl/ordq/edy_oq_steer.sv
rtl/ordq/edy_ord_queue.sv
