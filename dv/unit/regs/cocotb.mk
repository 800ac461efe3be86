# One build of the register unit test
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

SIM ?= verilator
TOPLEVEL_LANG := verilog
TOPLEVEL := edy_regs_tb
COCOTB_TOPLEVEL := edy_regs_tb
COCOTB_TEST_MODULES := test_regs,test_doorbell
export PYTHONPATH := $(REPO)/dv/unit/regs:$(REPO)/dv/unit/xlate:$(PYTHONPATH)

VERILOG_SOURCES := $(REPO)/rtl/pkg/edy_pkg.sv \
  $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/regs/regs.f $(REPO)/rtl/regs/regs_chk.f)) \
  $(REPO)/dv/unit/regs/edy_regs_tb.sv
EXTRA_ARGS += --assert -Wno-fatal
COMPILE_ARGS += --x-initial unique
# Flops start from random values; the random-start goal of the Makefile sets its own seeds
START_SEED ?= 1
COCOTB_PLUSARGS ?= +verilator+rand+reset+2 +verilator+seed+$(START_SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim
