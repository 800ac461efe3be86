# Translation unit tests on Verilator, at both ends of the window count, and
# at the largest lookup table

REPO := $(abspath ../../..)
BUILD_DIR ?= $(REPO)/build/unit/xlate
CONFIGS ?= 2 8

.PHONY: all lut-256 $(addprefix nwin-,$(CONFIGS))

all: $(addprefix nwin-,$(CONFIGS)) lut-256

lut-256:
	rm -f $(BUILD_DIR)/lut256/results.xml
	$(MAKE) -f $(CURDIR)/cocotb.mk N_WIN=8 N_LUT=256 \
	  SIM_BUILD=$(BUILD_DIR)/lut256 COCOTB_RESULTS_FILE=$(BUILD_DIR)/lut256/results.xml
	python3 $(CURDIR)/check_results.py $(BUILD_DIR)/lut256/results.xml

# An old results file would let the simulator's makefile skip the run, so it goes first
$(addprefix nwin-,$(CONFIGS)): nwin-%:
	rm -f $(BUILD_DIR)/nwin$*/results.xml
	$(MAKE) -f $(CURDIR)/cocotb.mk N_WIN=$* N_LUT=$(if $(filter 2,$*),16,128) \
	  SIM_BUILD=$(BUILD_DIR)/nwin$* COCOTB_RESULTS_FILE=$(BUILD_DIR)/nwin$*/results.xml
	python3 $(CURDIR)/check_results.py $(BUILD_DIR)/nwin$*/results.xml

# Eight windows on the simulator of the make include
include $(REPO)/tools/tools.mk

SIM_DIR := $(BUILD_DIR)/simulator
SIM_SOURCES := $(REPO)/rtl/pkg/edy_pkg.sv \
  $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/xlate/xlate.f $(REPO)/rtl/xlate/xlate_chk.f))
SIM_TOP := edy_xlate
SIM_DUT := edy_xlate
SIM_MODULES := test_xlate
SIM_PATH := $(CURDIR)
SIM_PARAMS := -GN_WIN=8 -GN_LUT=128
SIM_VARS := N_WIN=8 N_LUT=128
include $(REPO)/dv/unit/simulator.mk

# Bounded proof of the translated range, outside the default run
.PHONY: formal

formal:
	cd $(CURDIR)/formal && sby -f -d $(BUILD_DIR)/formal xlate.sby
