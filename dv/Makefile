# Top-level testbench of the bridge

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PYTHON ?= python3

include $(ROOT)/tools/tools.mk

BUILD_DIR ?= $(ROOT)/build/dv
SEED ?= 1
TESTS ?= test_smoke test_targets $(filter-out test_smoke test_targets,$(basename $(notdir $(wildcard $(ROOT)/dv/tests/test_*.py))))
TESTCASE ?=
JOBS ?= $(shell nproc)

# Parameters of the build, for example PARAMS="N_WIN=2 N_TAG=32"
PARAMS ?=
PARAM_TAG := $(if $(strip $(PARAMS)),$(subst =,,$(subst $() ,_,$(strip $(PARAMS)))),default)
MODEL_DIR := $(BUILD_DIR)/$(PARAM_TAG)$(if $(filter 1,$(COVERAGE)),_cov)

# Design, simulation models of the RAM macros, and the bound checkers
FILELISTS ?= $(ROOT)/rtl/edy_ntb.f $(wildcard $(ROOT)/rtl/sim/sim.f) \
  $(wildcard $(ROOT)/rtl/edy_ntb_bind.f)
BINDS ?= $(if $(wildcard $(ROOT)/rtl/edy_ntb_bind.f),,rtl/bind/*.sv)

RUN = $(PYTHON) $(ROOT)/dv/run/run.py --build-dir $(MODEL_DIR) --seed $(SEED) \
  $(addprefix --filelist ,$(FILELISTS)) $(if $(BINDS),$(foreach bind,$(BINDS),--bind '$(bind)'),--bind '') \
  $(addprefix --param ,$(PARAMS)) $(if $(TESTCASE),--testcase $(TESTCASE)) \
  $(if $(filter 1,$(COVERAGE)),--coverage) $(if $(filter 1,$(WAVES)),--waves)

.PHONY: build test smoke targets coverage sim-test params-ends clean

# Verilator model, built once per parameter set
build:
	$(RUN) build --jobs $(JOBS)

test: build
	$(RUN) test $(TESTS)

smoke: build
	$(RUN) test test_smoke

targets: build
	$(RUN) test test_targets

# Line and branch coverage in $(MODEL_DIR)/coverage.info
coverage:
	$(MAKE) test COVERAGE=1
	verilator_coverage --write-info $(BUILD_DIR)/$(PARAM_TAG)_cov/coverage.info \
	  $(BUILD_DIR)/$(PARAM_TAG)_cov/coverage_*.dat

# The same modules on the simulator that the make include names
sim-test:
	SIM_COCOTB="$(SIM_COCOTB) $(if $(SIM_RANDOM_START),$(SIM_RANDOM_START) edy_ntb)" \
	  SIM_COCOTB_ENV="$(SIM_COCOTB_ENV)" $(RUN) ext $(TESTS)

# Smoke test at both ends of every parameter range
params-ends:
	$(MAKE) smoke PARAMS="N_WIN=2 N_LUT=16 N_TAG=32 N_LOCK=8 SYNC_KIB=16"
	$(MAKE) smoke PARAMS="N_WIN=8 N_LUT=256 N_TAG=512 N_LOCK=64 SYNC_KIB=256"

clean:
	rm -rf $(BUILD_DIR)
