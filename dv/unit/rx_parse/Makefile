# Unit testbench of the ingress parser (cocotb, Verilator)

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/unit/rx_parse

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = edy_rx_parse
COCOTB_TEST_MODULES = test_rx_parse

VERILOG_SOURCES = $(addprefix $(REPO_ROOT)/,$(shell cat $(REPO_ROOT)/rtl/ingress/rx_parse.f)) \
  $(REPO_ROOT)/rtl/bind/edy_rx_parse_chk.sv

SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml
COMPILE_ARGS += --assert -Wno-fatal -Wno-lint -Wno-style
# Registers without reset start from random values
COMPILE_ARGS += --x-assign unique --x-initial unique
START_SEED ?= 1
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(START_SEED)

# Line, branch and toggle coverage into BUILD_DIR/coverage.dat
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-toggle
  COCOTB_PLUSARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

include $(shell cocotb-config --makefiles)/Makefile.sim

# The same tests on the simulator of the make include
REPO := $(REPO_ROOT)
include $(REPO)/tools/tools.mk

SIM_DIR := $(BUILD_DIR)/simulator
SIM_SOURCES := $(VERILOG_SOURCES)
SIM_TOP := edy_rx_parse
SIM_DUT := edy_rx_parse
SIM_MODULES := test_rx_parse
SIM_PATH := $(CURDIR)
include $(REPO)/dv/unit/simulator.mk
