DATAPATH_BUILD := $(BUILD)/datapath
DATAPATH_BIN := $(DATAPATH_BUILD)/Vtb_datapath
DATAPATH_RTL := $(shell cat dv/unit/datapath/datapath.f)
DATAPATH_SOURCES := $(DATAPATH_RTL) dv/unit/datapath/tb_datapath.sv

# the count line of the testbench and the items that must reach their plan
DATAPATH_ITEMS := butterfly groups checked,twiddle values checked,bfp passes checked

UNIT_TESTS += test-datapath

.PHONY: build-datapath test-datapath

$(DATAPATH_BIN): $(DATAPATH_SOURCES) $(COV_STAMP)
	@mkdir -p $(DATAPATH_BUILD)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wall -Wno-fatal -Wno-UNUSEDPARAM $(COV_VFLAGS) --top-module tb_datapath \
	  --Mdir $(DATAPATH_BUILD)/obj --build-jobs $(JOBS) --output-split 4000 --output-split-cfuncs 400 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -o ../Vtb_datapath $(DATAPATH_SOURCES)

build-datapath: $(DATAPATH_BIN)

test-datapath: build-datapath
	$(DATAPATH_BIN) +verilator+quiet $(call cov_file,datapath) > $(DATAPATH_BUILD)/test.log 2>&1; \
		status=$$?; cat $(DATAPATH_BUILD)/test.log; \
		awk -v name=datapath -v items='$(DATAPATH_ITEMS)' -f dv/unit/result.awk $(DATAPATH_BUILD)/test.log && \
		test $$status -eq 0
