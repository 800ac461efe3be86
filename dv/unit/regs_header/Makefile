# Register header against the RTL packages

REPO := $(abspath ../../..)
BUILD_DIR ?= $(REPO)/build/unit/regs_header

.PHONY: all check

all: check

check:
	python3 check_header.py $(BUILD_DIR)
