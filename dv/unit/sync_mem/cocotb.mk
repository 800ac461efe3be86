# One build of the synchronization memory unit test
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

SIM ?= verilator
TOPLEVEL_LANG := verilog
TB ?= sync_mem
COCOTB_TOPLEVEL := edy_$(TB)_tb
COCOTB_TEST_MODULES := $(if $(filter lcq,$(TB)),test_lcq_orphan,test_sync_mem)
export PYTHONPATH := $(REPO)/dv/unit/sync_mem:$(PYTHONPATH)
export SYNC_KIB

include $(REPO)/dv/unit/sync_mem/sources.mk
VERILOG_SOURCES := $(addprefix $(REPO)/,$(if $(filter lcq,$(TB)),$(LCQ_TB_SOURCES),$(SYNC_TB_SOURCES)))
COMPILE_ARGS += --assert -Wno-fatal -Wno-lint -Wno-style -GSYNC_KIB=$(SYNC_KIB) \
  --x-assign unique --x-initial unique
# Flops and RAMs start from random values
START_SEED ?= 1
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(START_SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim
