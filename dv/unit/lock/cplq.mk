# One build of the atomic engine's completion queue alone
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

SIM ?= verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := edy_atomic_cplq
COCOTB_TEST_MODULES := test_cplq
export PYTHONPATH := $(REPO)/dv/unit/lock:$(REPO)/dv/unit/np_track:$(REPO)/dv/unit/xlate:$(PYTHONPATH)
export CPLQ_DEPTH

VERILOG_SOURCES := $(addprefix $(REPO)/,rtl/pkg/edy_pkg.sv rtl/common/edy_ram_pkg.sv \
  rtl/common/edy_ram_macro.sv rtl/common/edy_ram_sp.sv $(shell cat $(REPO)/rtl/sim/sim.f) \
  rtl/np/edy_np_pkg.sv rtl/np/edy_atomic_cplq.sv)
COMPILE_ARGS += --assert -Wno-fatal -GDEPTH=$(CPLQ_DEPTH) --x-assign unique --x-initial unique
# Flops and RAMs start from random values
START_SEED ?= 1
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(START_SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim
