# Translation unit tests on Verilator, at both ends of the window count

REPO := $(abspath ../../..)
BUILD_DIR ?= $(REPO)/build/unit/xlate
CONFIGS ?= 2 8

.PHONY: all $(addprefix nwin-,$(CONFIGS))

all: $(addprefix nwin-,$(CONFIGS))

$(addprefix nwin-,$(CONFIGS)): nwin-%:
	$(MAKE) -f $(CURDIR)/cocotb.mk N_WIN=$* N_LUT=$(if $(filter 2,$*),16,128) \
	  SIM_BUILD=$(BUILD_DIR)/nwin$* COCOTB_RESULTS_FILE=$(BUILD_DIR)/nwin$*/results.xml
	python3 $(CURDIR)/check_results.py $(BUILD_DIR)/nwin$*/results.xml

# Bounded proof of the translated range, outside the default run
.PHONY: formal

formal:
	cd $(CURDIR)/formal && sby -f -d $(BUILD_DIR)/formal xlate.sby
