# cocotb build of one unit under test, UNIT = tx_arb or lcq

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
UNIT ?= tx_arb
BUILD_DIR ?= $(REPO_ROOT)/build/unit/tx_arb/$(UNIT)

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = edy_$(UNIT)
COCOTB_TEST_MODULES = test_$(UNIT)

VERILOG_SOURCES = $(REPO_ROOT)/rtl/pkg/edy_pkg.sv \
  $(REPO_ROOT)/rtl/sync/edy_sync_pkg.sv \
  $(REPO_ROOT)/rtl/common/edy_fifo.sv \
  $(REPO_ROOT)/rtl/np/edy_np_fifo2.sv \
  $(REPO_ROOT)/rtl/sync/edy_sync_queue2.sv \
  $(addprefix $(REPO_ROOT)/,$(shell cat $(REPO_ROOT)/rtl/egress/egress.f)) \
  $(REPO_ROOT)/rtl/bind/edy_fifo_chk.sv \
  $(REPO_ROOT)/rtl/bind/edy_$(UNIT)_chk.sv

SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml
COMPILE_ARGS += --assert -Wno-fatal -Wno-lint -Wno-style

# Flops start from random values on a fixed seed, so nothing can lean on a
# start value that reset does not give
EXTRA_ARGS += --x-assign unique --x-initial unique
START_SEED ?= 1
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(START_SEED)
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

include $(shell cocotb-config --makefiles)/Makefile.sim

REPO := $(REPO_ROOT)
include $(REPO)/tools/tools.mk

SIM_DIR := $(BUILD_DIR)/simulator
SIM_SOURCES := $(VERILOG_SOURCES)
SIM_TOP := edy_$(UNIT)
SIM_DUT := edy_$(UNIT)
SIM_MODULES := test_$(UNIT)
SIM_PATH := $(CURDIR)
include $(REPO)/dv/unit/simulator.mk
