# Layout of one unit on ASAP7, for the stock OpenROAD flow
# The Makefile's pnr target sets PNR_TOP, PNR_NETLIST, PNR_SDC and PNR_MACROS.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(WC_NLDM_DFF_LIB_FILE) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(BC_NLDM_DFF_LIB_FILE) $(ADDITIONAL_LIBS)

# RAM macros of the wrapper
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fakeram.*

export CORE_UTILIZATION = $(PNR_UTILIZATION)
export PLACE_DENSITY = 0.65

# Hold repair after the clock tree and after global routing aims at 10 ps of
# hold slack instead of none, because it times with estimated wires and the
# routed ones can come out faster.
# The ordering queue's inputs from translation came out 14 ps faster once
# routed and missed hold at WC by 3.8 ps, so that unit aims at 20 ps.
HOLD_MARGIN_edy_ord_queue = 20
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(PNR_TOP)),10)

# Rewriter slews
# Its routed nets between the 26 macros came out slower than global routing
# had estimated (284 slew violations after the route), so its slews are
# repaired 20% under the limit. A setup margin of 10 ps was tried with it and
# left the flop outputs 20.7 ps short instead of 1.5, so there is none.
SLEW_MARGIN_edy_cpl_rewrite = 20
export SLEW_MARGIN = $(or $(SLEW_MARGIN_$(PNR_TOP)),0)

# Hooks of the flow
PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export POST_CTS_TCL = $(PNR_CONFIG_DIR)/hold.tcl

# Pin groups of a unit, where one is given
export IO_CONSTRAINTS = $(wildcard $(PNR_CONFIG_DIR)/pins_$(PNR_TOP).tcl)

# The reset is timed from placement on, once its buffer tree exists
export RESET_TREE_BUILT = 1

# Port delays count from the clock's arrival at one of the unit's registers,
# so that each corner sees its own clock tree
export PORTS_ON_TREE = 1
