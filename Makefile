SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

TOP := ppl_fft_top
RTL_LIST := rtl/ppl_fft_top.f
MACRO_LIBS := $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x32.lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram_512x8.lib)

.DEFAULT_GOAL := all

UNIT_TESTS :=
TOP_TESTS :=

include $(sort $(wildcard dv/*/unit.mk dv/unit/*/unit.mk))
-include dv/top.mk
-include dv/accuracy/accuracy.mk
-include syn/syn.mk
-include syn/gls.mk
-include dv/formal/control.mk

.PHONY: all lint lint-verilator lint-slang test elab clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/ppl_lint.vlt -f $(RTL_LIST)
	verilator --lint-only -Wall -DSYNTHESIS --top-module $(TOP) rtl/ppl_lint.vlt -f $(RTL_LIST) syn/macros/*.sv

lint-slang:
	slang --top $(TOP) -f $(RTL_LIST)
	slang --top $(TOP) -DSYNTHESIS -f $(RTL_LIST) syn/macros/*.sv

test: $(UNIT_TESTS) $(TOP_TESTS)

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p 'read_liberty -lib $(MACRO_LIBS); read_slang -DSYNTHESIS --top $(TOP) $(shell cat $(RTL_LIST)); tcl syn/elab.tcl'
	@echo "elab: no latch, loop, undriven or multiply driven net in $(TOP)"

clean:
	rm -rf $(BUILD)
