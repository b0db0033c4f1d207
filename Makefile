# Cenote-NPU build and test entry points.
SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
SEED ?= 1
VERILATOR ?= verilator
VFLAGS := -CFLAGS -I$(CURDIR)/sw/include --timing --assert -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDPARAM --x-assign unique --x-initial unique -O2 -j 4
UNITS := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint elab test unit model synth pnr clean

all: lint test elab

# UNIT TESTBENCHES
# dv/unit/NAME/files.f lists the RTL and testbench of unit NAME, top tb_NAME
$(BUILD)/unit/%/Vtb: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(VFLAGS) --Mdir $(@D)/obj -o ../Vtb --top tb_$* -f dv/unit/$*/files.f > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

unit-%: $(BUILD)/unit/%/Vtb
	@cd $(BUILD)/unit/$* && ./Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) | tee run.log | tail -5
	@scripts/check_result.sh $(BUILD)/unit/$*/run.log

unit: $(addprefix unit-,$(UNITS))

FORCE:

clean:
	rm -rf $(BUILD)
