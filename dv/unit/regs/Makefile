# Register file and error unit tests on Verilator

REPO := $(abspath ../../..)
BUILD_DIR ?= $(REPO)/build/xlreg/unit_regs

.PHONY: all

all:
	$(MAKE) -f $(CURDIR)/cocotb.mk SIM_BUILD=$(BUILD_DIR) COCOTB_RESULTS_FILE=$(BUILD_DIR)/results.xml
	python3 $(REPO)/dv/unit/xlate/check_results.py $(BUILD_DIR)/results.xml
