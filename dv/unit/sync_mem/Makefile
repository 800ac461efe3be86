# Synchronization memory unit tests on Verilator, at the default size and both ends of the range,
# and the local completers on the memory at the default size

REPO := $(abspath ../../..)
BUILD_DIR ?= $(REPO)/build/unit/sync_mem
CONFIGS ?= kib128 kib16 kib256 lcq
JOBS ?= 2

KIB_kib128 := 128
KIB_kib16 := 16
KIB_kib256 := 256
KIB_lcq := 128
TB_lcq := lcq

.PHONY: all $(CONFIGS)

all:
	$(MAKE) --jobs=$(JOBS) --keep-going $(CONFIGS)

# An old results file would let the simulator's makefile skip the run, so it goes first
$(CONFIGS):
	rm -f $(BUILD_DIR)/$@/results.xml
	$(MAKE) -f $(CURDIR)/cocotb.mk SYNC_KIB=$(KIB_$@) TB=$(or $(TB_$@),sync_mem) \
	  SIM_BUILD=$(BUILD_DIR)/$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/$@/results.xml
	python3 $(REPO)/dv/unit/np_track/check_results.py $(BUILD_DIR)/$@/results.xml

# The default size on the simulator that the make include names, four-state, so
# that an unknown read word that reaches a completion is seen
include $(REPO)/tools/tools.mk
include $(CURDIR)/sources.mk

SIM_DIR := $(BUILD_DIR)/simulator
SIM_SOURCES := $(addprefix $(REPO)/,$(SYNC_TB_SOURCES))
SIM_TOP := edy_sync_mem_tb
SIM_MODULES := test_sync_mem
SIM_PATH := $(CURDIR)
SIM_PARAMS := -GSYNC_KIB=128
SIM_VARS := SYNC_KIB=128
include $(REPO)/dv/unit/simulator.mk


# sim-test also runs the local completer testbench on the same simulator
ifeq ($(SIM_LCQ_DONE),)
sim-test: sim-test-lcq
endif

.PHONY: sim-test-lcq
sim-test-lcq:
	$(MAKE) sim-test SIM_LCQ_DONE=1 SIM_DIR=$(BUILD_DIR)/lcq/simulator SIM_TOP=edy_lcq_tb \
	  SIM_MODULES=test_lcq_orphan SIM_SOURCES="$(addprefix $(REPO)/,$(LCQ_TB_SOURCES))"
