# Commands of the simulator, synthesis, router and equivalence checker

GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck
LAYPNR ?= laypnr

TOOL_COMMANDS := $(GATESYN) $(POPPY) $(EQCHECK) $(LAYPNR)

# Simulator
# SIM_RUN compiles and runs a SystemVerilog testbench and exits 1 on $error
# or a failed assertion. Append -f FILES.f --top TOP and the testbench's own
# options.
SIM_SEED ?= 1
SIM_RUN = $(POPPY) sim --seed $(SIM_SEED)

# cocotb on the simulator. Run SIM_COCOTB with SIM_COCOTB_ENV in the
# environment and COCOTB_TEST_MODULES, COCOTB_TOPLEVEL and PYTHONPATH set by
# the caller, then append -f FILES.f --top TOP. A failed cocotb test still
# exits 0 here, so the caller must read the results file.
COCOTB_CONFIG ?= cocotb-config
SIM_COCOTB = $(POPPY) sim --seed $(SIM_SEED) --timescale 1ns/1ps \
  -vpi $(shell $(COCOTB_CONFIG) --lib-name-path vpi icarus)
SIM_COCOTB_ENV = PYGPI_PYTHON_BIN='$(shell $(COCOTB_CONFIG) --python-bin)' \
  GPI_USERS='$(shell $(COCOTB_CONFIG) --libpython);$(shell $(COCOTB_CONFIG) --pygpi-entry-point)'

# Under cocotb the simulator reports a failed concurrent assertion only in its
# log, so the caller must search the log for this marker
SIM_ASSERT_FAIL = [ProcAssertFail]

# Gate-level runs: append to SIM_RUN or SIM_COCOTB. Timing checks and path
# delays are off, so only function is checked. With two build threads the
# small build's netlist of 927,000 cells ran in 6.5 GB.
SIM_GATE_OPTIONS := -nospecify --build-threads 2

# Cell models without delays for gate-level runs, written to $(1) from the
# functions in the cell libraries. With the kit's own Verilog models the
# small build's netlist passed 10 GB in the simulator while still compiling.
define cell_models_run
	$(GATESYN) models $(addprefix --lib ,$(SYNTH_CELL_LIBS)) -o $(1) > $(1).log 2>&1 || { cat $(1).log; exit 1; }
endef

# Random start state for SIM_RUN and SIM_COCOTB; append the module name of
# the design under test. The top-level runner sets SIM_START_SEED to the
# field {start_seed} and fills in each test module's own seed.
SIM_START_SEED ?= $(SIM_SEED)
SIM_RANDOM_START = --two-state=random:$(SIM_START_SEED) --two-state-module

# Elaboration check
# Synthesis lint refuses latches, combinational loops and undriven or
# multiply driven nets, and exits 1 on any of them. Warnings fail as well.
# The macro models are trusted sources that only declare the black boxes.
ELAB_CMD = $(GATESYN) lint --top $(TOP) --rules chip --no-latches \
  $(addprefix --blackbox ,$(RAM_MACROS)) \
  $(addprefix --ours ,$(shell cat $(MODEL_LIST))) \
  --lists $(ELAB_DIR)/ -f $(DESIGN_LIST)

define elab_run
	mkdir -p $(ELAB_DIR)
	$(ELAB_CMD) > $(ELAB_DIR)/elab.log 2>&1 || { cat $(ELAB_DIR)/elab.log; exit 1; }
	if grep -E '^(Warning|ERROR)' $(ELAB_DIR)/elab.log; then exit 1; fi
	echo "elab: $(TOP) clean"
endef

# Synthesis
# ASAP7 RVT cells at the slow corner, then the RAM macros, because the first
# library sets the time unit.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib)
SYNTH_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(RAM_MACROS)))
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= medium
# With SYNTH_UNIT_PATHS set, the run also reports the worst path from each
# unit into another, and summary.txt gets the worst of them by ideal clocks
# and by the layout estimate (tools/synth_summary.py reads them from the log).

define synth_run
	mkdir -p $(SYNTH_DIR)
	SYNTH_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' SYNTH_TOP=$(SYNTH_TOP) \
	  SYNTH_FILES=$(DESIGN_LIST) SYNTH_SDC=$(SDC) SYNTH_OUT=$(SYNTH_DIR) SYNTH_PARAMS='$(SYNTH_PARAMS)' \
	  SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) \
	  SYNTH_UNIT_PATHS='$(SYNTH_UNIT_PATHS)' SYNTH_UNIT_GROUPS='$(SYNTH_UNIT_GROUPS)' \
	  $(GATESYN) tools/synth.tcl 2>&1 | tee $(SYNTH_DIR)/synth.log
	grep -h '\[FLOW-040\]' $(SYNTH_DIR)/synth.log >> $(SYNTH_DIR)/summary.txt || true
	$(PYTHON) tools/synth_summary.py $(if $(SYNTH_UNIT_PATHS),--unit-paths) \
	  $(SYNTH_DIR)/synth.log >> $(SYNTH_DIR)/summary.txt
	{ grep -ohE '^\s*fakeram7_[0-9x]+' $(SYNTH_DIR)/$(SYNTH_TOP).v || true; } | sort | uniq -c \
	  | awk '{ print "macro " $$2 ": " $$1 }' >> $(SYNTH_DIR)/summary.txt
	cat $(SYNTH_DIR)/summary.txt
endef

# Router
# The stock OpenROAD flow runs with the router in OpenROAD's place. The
# recipe sets unit_dir and macros in its shell. The hook writes the router's
# count of open nets to opens.txt among the reports. The units of
# PNR_ROUTED_REPAIR get a second hook, which repairs timing on the extracted
# route.
LAYOUT_EXE ?= $(shell command -v $(LAYPNR))
PNR_HOOK := $(CURDIR)/tools/pnr_final.tcl
PNR_ROUTE_HOOK := $(CURDIR)/tools/pnr_route.tcl

define pnr_run
	OPENROAD_EXE=$(LAYOUT_EXE) POST_FINAL_REPORT_TCL=$(PNR_HOOK) \
	  $(if $(filter $(PNR_TOP),$(PNR_ROUTED_REPAIR)),POST_DETAIL_ROUTE_TCL=$(PNR_ROUTE_HOOK)) \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(CURDIR)/$$unit_dir/flow \
	  FLOW_VARIANT=base NUM_CORES=$(PNR_CORES) PNR_TOP=$(PNR_TOP) \
	  PNR_UTILIZATION=$(or $(PNR_UTILIZATION_$(PNR_TOP)),$(PNR_UTILIZATION_DEFAULT)) \
	  PNR_NETLIST=$(CURDIR)/$$unit_dir/synth/$(PNR_TOP).v PNR_SDC=$(CURDIR)/$(SDC) \
	  PNR_MACROS="$$macros" > $$unit_dir/flow.log 2>&1
endef

# Equivalence of the routed netlist with the RTL
# The reference is the RTL at the unit's parameters, with the RAM macros as
# black boxes compared at their pins. The boxes come from the reference's own
# list, so the macros' Liberty files stay out of the job. The checker wants its inputs one
# folder below the folder it runs in. The units of EQUIV_RESET_UNITS are
# compared from reset, with rst_n held low for EQUIV_RESET_CYCLES cycles first.
EQUIV_RESET_CYCLES ?= 2

define equiv_run
	mkdir -p $$unit_dir/equiv/in
	cp $$unit_dir/flow/results/asap7/$(PNR_TOP)/base/6_final.v $$unit_dir/equiv/in/net.v
	cp -r $$unit_dir/synth/stages $$unit_dir/equiv/in/stages
	$(GATESYN) ref --top $(PNR_TOP) $(addprefix -G ,$(PNR_PARAMS_$(PNR_TOP))) \
	  $(addprefix --blackbox ,$(RAM_MACROS)) -o $$unit_dir/equiv/in/ref.v \
	  $$(grep -v '^[-+]' $(DESIGN_LIST)) $$(grep -v '^[-+]' $(MODEL_LIST)) \
	  > $$unit_dir/equiv/ref.log 2>&1
	# The stages name the RAM macros without defining them, and the checker
	# skips every stage it cannot read, so each copy that names one gets the
	# boxes appended
	for stage in $$(grep -l -F $(addprefix -e ,$(RAM_MACROS)) $$unit_dir/equiv/in/stages/*.v); do
	  cat $$unit_dir/equiv/in/ref.v.boxes >> $$stage
	done
	{
	  echo "input_paths:"
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"
	  echo "verilog_design1_top: '$(PNR_TOP)'"
	  echo "verilog_design2_top: '$(PNR_TOP)'"
	  echo "liberty_files: [$$(printf "'%s', " $(SYNTH_CELL_LIBS) | sed 's/, $$//')]"
	  echo "mode: replace"
	  echo "golden_x: free"
	  echo "coarse_cells: true"
	  echo "clock: ['clk']"
	  $(if $(filter $(PNR_TOP),$(EQUIV_RESET_UNITS)),echo "reset: {rst_n: 0}"; echo "reset_cycles: $(EQUIV_RESET_CYCLES)")
	  echo "hints: ['in/stages']"
	  echo "budget_wall_s: $(or $(EQUIV_BUDGET_$(PNR_TOP)),$(EQUIV_BUDGET))"
	  echo "threads: $(EQUIV_THREADS)"
	  echo "report_json: report.json"
	} > $$unit_dir/equiv/job.yaml
	status=0
	(cd $$unit_dir/equiv && $(EQCHECK) --config job.yaml) > $$unit_dir/equiv.log 2>&1 || status=$$?
	# A proof that does not pass ends its log with the points the checker
	# left open, which tell where to look
	if [ $$status -ne 0 ]; then
	  $(PYTHON) -c 'import json, sys; report = json.load(open(sys.argv[1])); print(report["why"]); print(report["hints"])' \
	    $$unit_dir/equiv/report.json >> $$unit_dir/equiv.log 2>&1 || true
	fi
	[ $$status -eq 0 ]
endef
