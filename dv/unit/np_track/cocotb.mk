# One build of the read path unit test
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

SIM ?= verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := edy_np_path
COCOTB_TEST_MODULES := test_np_track
export PYTHONPATH := $(REPO)/dv/unit/np_track:$(REPO)/dv/unit/xlate:$(PYTHONPATH)
export NP_TAGS NP_TESTS QUAR_LOG2

VERILOG_SOURCES := $(addprefix $(REPO)/,rtl/common/edy_ram_pkg.sv rtl/common/edy_ram_macro.sv \
  rtl/common/edy_ram_sp.sv rtl/common/edy_fifo.sv $(shell cat $(REPO)/rtl/np/np.f) \
  rtl/common/edy_atomic_alu.sv \
  $(shell cat $(REPO)/rtl/np/np_chk.f))
COMPILE_ARGS += --assert -Wno-fatal -DEDY_RAM_BEHAVIOURAL -GN_TAG=$(NP_TAGS) -GQUAR_LOG2=$(QUAR_LOG2) \
  --x-assign unique --x-initial unique $(if $(NP_LOCKS),-GN_LOCK=$(NP_LOCKS))
# Flops and RAMs start from random values
START_SEED ?= 1
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(START_SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim
