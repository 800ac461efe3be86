# Sources of the synchronization memory testbench, relative to the repository
SYNC_TB_SOURCES := rtl/pkg/edy_pkg.sv rtl/common/edy_ram_pkg.sv rtl/common/edy_ram_macro.sv \
  rtl/common/edy_ram_sp.sv rtl/common/edy_fifo.sv rtl/common/edy_atomic_alu.sv \
  $(shell cat $(REPO)/rtl/sync/sync.f) $(shell cat $(REPO)/rtl/sim/sim.f) \
  rtl/bind/edy_fifo_chk.sv rtl/bind/edy_sync_queue2_chk.sv rtl/bind/edy_sync_bank_chk.sv \
  rtl/bind/edy_sync_mem_chk.sv rtl/bind/edy_local_post_split_chk.sv \
  dv/unit/sync_mem/edy_sync_mem_tb.sv

# Sources of the local completer testbench, both completers on the memory
LCQ_TB_SOURCES := rtl/pkg/edy_pkg.sv rtl/common/edy_ram_pkg.sv rtl/common/edy_ram_macro.sv \
  rtl/common/edy_ram_sp.sv rtl/common/edy_fifo.sv rtl/common/edy_atomic_alu.sv rtl/np/edy_np_fifo2.sv \
  $(shell cat $(REPO)/rtl/sync/sync.f) $(shell cat $(REPO)/rtl/sim/sim.f) rtl/egress/edy_lcq.sv \
  rtl/bind/edy_fifo_chk.sv rtl/bind/edy_sync_queue2_chk.sv rtl/bind/edy_sync_bank_chk.sv \
  rtl/bind/edy_sync_mem_chk.sv rtl/bind/edy_local_post_split_chk.sv rtl/bind/edy_lcq_chk.sv \
  dv/unit/sync_mem/edy_lcq_tb.sv
