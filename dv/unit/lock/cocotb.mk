# One build of the lock stage unit test
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

SIM ?= verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := edy_lock
COCOTB_TEST_MODULES := test_lock
export PYTHONPATH := $(REPO)/dv/unit/lock:$(REPO)/dv/unit/np_track:$(REPO)/dv/unit/xlate:$(PYTHONPATH)
export LOCK_ENTRIES LOCK_TESTS

VERILOG_SOURCES := $(addprefix $(REPO)/,rtl/pkg/edy_pkg.sv rtl/common/edy_ram_pkg.sv \
  rtl/common/edy_ram_macro.sv rtl/common/edy_ram_sp.sv $(shell cat $(REPO)/rtl/sim/sim.f) \
  rtl/np/edy_lock_buf.sv rtl/np/edy_lock_in.sv rtl/np/edy_lock_park.sv rtl/np/edy_lock.sv \
  rtl/bind/edy_lock_chk.sv)
COMPILE_ARGS += --assert -Wno-fatal -GN_LOCK=$(LOCK_ENTRIES) --x-assign unique --x-initial unique
# Flops start from random values
START_SEED ?= 1
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(START_SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim
