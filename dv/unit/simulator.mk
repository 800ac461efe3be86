# A unit testbench on the simulator of the make include, four-state. The
# including Makefile sets SIM_DIR, SIM_SOURCES, SIM_TOP, SIM_MODULES and
# SIM_PATH, and may set SIM_PARAMS (-GNAME=VALUE), SIM_VARS (NAME=VALUE for the
# tests) and SIM_DUT, the module that starts from random values instead of X.

SIM_DUT ?=
SIM_PARAMS ?=
SIM_VARS ?=
START_SEED ?= 1
CHECK_RESULTS ?= python3 $(REPO)/dv/unit/np_track/check_results.py

.PHONY: sim-test

# A failed concurrent assertion shows only in the log, so the log is searched too
sim-test: SIM_START_SEED = $(START_SEED)
sim-test:
	mkdir -p $(SIM_DIR)
	rm -f $(SIM_DIR)/results.xml
	printf '%s\n' $(SIM_SOURCES) > $(SIM_DIR)/files.f
	cd $(SIM_DIR) && env $(SIM_COCOTB_ENV) COCOTB_TEST_MODULES=$(SIM_MODULES) COCOTB_TOPLEVEL=$(SIM_TOP) \
	  TOPLEVEL_LANG=verilog COCOTB_RESULTS_FILE=$(SIM_DIR)/results.xml PYTHONPATH=$(SIM_PATH) $(SIM_VARS) \
	  $(SIM_COCOTB) $(if $(SIM_DUT),$(SIM_RANDOM_START) $(SIM_DUT)) $(SIM_PARAMS) -f $(SIM_DIR)/files.f --top $(SIM_TOP) \
	  > $(SIM_DIR)/sim.log 2>&1
	if grep -F -- '$(SIM_ASSERT_FAIL)' $(SIM_DIR)/sim.log; then echo "$(SIM_DIR): assertion failed"; exit 1; fi
	$(CHECK_RESULTS) $(SIM_DIR)/results.xml
