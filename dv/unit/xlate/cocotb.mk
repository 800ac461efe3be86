# One build of the translation unit test
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

SIM ?= verilator
TOPLEVEL_LANG := verilog
TOPLEVEL := edy_xlate
COCOTB_TOPLEVEL := edy_xlate
COCOTB_TEST_MODULES := test_xlate
export PYTHONPATH := $(REPO)/dv/unit/xlate:$(PYTHONPATH)
export N_WIN N_LUT

VERILOG_SOURCES := $(REPO)/rtl/pkg/edy_pkg.sv \
  $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/xlate/xlate.f $(REPO)/rtl/xlate/xlate_chk.f))
EXTRA_ARGS += --assert -Wno-fatal -GN_WIN=$(N_WIN) -GN_LUT=$(N_LUT)
COMPILE_ARGS += --x-assign unique --x-initial unique
# Flops start from random values
START_SEED ?= 1
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(START_SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim
