# Unit test of the ordering queues on Verilator
REPO ?= $(abspath ../../..)
FILE_LISTS := rtl/common/common.f rtl/sim/sim.f rtl/ordq/ordq.f rtl/common/common_chk.f rtl/ordq/ordq_chk.f

SIM ?= verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := edy_ord_queue
COCOTB_TEST_MODULES := test_ord_queue
SIM_BUILD ?= $(REPO)/build/unit/ord_queue
export COCOTB_RESULTS_FILE ?= $(SIM_BUILD)/results.xml
VERILOG_SOURCES := $(REPO)/rtl/pkg/edy_pkg.sv $(REPO)/rtl/xlate/edy_xlate_pkg.sv \
	$(addprefix $(REPO)/,$(shell cat $(addprefix $(REPO)/,$(FILE_LISTS))))
COMPILE_ARGS += --assert -Wno-fatal -Wno-UNUSEDPARAM --x-assign unique --x-initial unique
# Flops and RAMs start from random values
START_SEED ?= 1
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(START_SEED)
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

include $(shell cocotb-config --makefiles)/Makefile.sim

# The same tests on the simulator of the make include
include $(REPO)/tools/tools.mk

SIM_DIR := $(SIM_BUILD)/simulator
SIM_SOURCES := $(VERILOG_SOURCES)
SIM_TOP := edy_ord_queue
SIM_DUT := edy_ord_queue
SIM_MODULES := test_ord_queue
SIM_PATH := $(CURDIR)
include $(REPO)/dv/unit/simulator.mk

# RAM wrapper and flop FIFO, self-checking
PRIM_BUILD := $(REPO)/build/unit/ord_queue_primitives
PRIM_SOURCES := $(addprefix $(REPO)/,$(shell cat $(addprefix $(REPO)/,rtl/common/common.f \
	rtl/sim/sim.f rtl/common/common_chk.f))) $(CURDIR)/tb_primitives.sv

.PHONY: primitives
primitives:
	verilator --binary --assert -Wno-fatal --top-module tb_primitives -Mdir $(PRIM_BUILD) \
	  -o tb_primitives $(PRIM_SOURCES)
	$(PRIM_BUILD)/tb_primitives
