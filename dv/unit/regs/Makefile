# Register file and error unit tests on Verilator

REPO := $(abspath ../../..)
BUILD_DIR ?= $(REPO)/build/unit/regs
CHECK_RESULTS := python3 $(REPO)/dv/unit/xlate/check_results.py

# Random start state, one run per seed on the same build
RANDOM_SEEDS ?= 1 2 3 4

.PHONY: all random-start

all:
	$(MAKE) -f $(CURDIR)/cocotb.mk SIM_BUILD=$(BUILD_DIR) COCOTB_RESULTS_FILE=$(BUILD_DIR)/results.xml
	$(CHECK_RESULTS) $(BUILD_DIR)/results.xml
	$(MAKE) random-start

random-start:
	status=0; \
	for seed in $(RANDOM_SEEDS); do \
	  results=$(BUILD_DIR)/random_start_$$seed.xml; \
	  $(MAKE) -f $(CURDIR)/cocotb.mk SIM_BUILD=$(BUILD_DIR) COCOTB_TEST_MODULES=test_random_start \
	    COCOTB_RESULTS_FILE=$$results COCOTB_PLUSARGS="+verilator+rand+reset+2 +verilator+seed+$$seed" \
	    && $(CHECK_RESULTS) $$results || status=1; \
	done; \
	exit $$status
