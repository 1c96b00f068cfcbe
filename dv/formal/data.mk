DATA_MK := $(lastword $(MAKEFILE_LIST))
BUILD ?= build
DATA_DIR := dv/formal
DATA_BUILD ?= $(BUILD)/formal-data
DATA_JOBS ?= 2

DATA_TASKS := pool_bank load_peak load_peak_cover winograd

DATA_SIM_SOURCES := rtl/ppl_pkg.sv rtl/ppl_size_rom_pkg.sv rtl/ppl_plan_pkg.sv \
	rtl/ppl_bank_map.sv rtl/ppl_digit_reverse.sv rtl/ppl_fifo.sv rtl/ppl_load_map.sv \
	rtl/ppl_load_window.sv rtl/ppl_load.sv rtl/ppl_sram_sp.sv rtl/ppl_buffer_pool_bank.sv \
	rtl/ppl_butterfly_scale.sv rtl/ppl_butterfly_radix3.sv rtl/ppl_butterfly_radix5.sv \
	$(DATA_DIR)/ppl_formal_ref_pkg.sv $(DATA_DIR)/ppl_formal_pool_bank.sv \
	$(DATA_DIR)/ppl_formal_load_peak.sv $(DATA_DIR)/ppl_formal_winograd.sv \
	$(DATA_DIR)/ppl_formal_data_tb.sv
# every register without a reset starts from a random value of this seed
DATA_SIM_SEED ?= 1

.PHONY: formal formal-data formal-data-proofs formal-data-sim

formal: formal-data

# every proof even when one fails, then the simulation
formal-data:
	@status=0; \
	$(MAKE) -f $(DATA_MK) --no-print-directory -k -j$(DATA_JOBS) formal-data-proofs || status=1; \
	$(MAKE) -f $(DATA_MK) --no-print-directory formal-data-sim || status=1; \
	exit $$status

formal-data-proofs: $(addprefix formal-data-,$(DATA_TASKS))

# sby exits nonzero on a failed, undecided or timed-out task
formal-data-%:
	@mkdir -p $(DATA_BUILD)
	@TMPDIR=/tmp sby -f -d $(DATA_BUILD)/$* $(DATA_DIR)/ppl_data.sby $* \
		> $(DATA_BUILD)/$*.log 2>&1; \
	status=$$?; \
	echo "data $*: $$(grep -o 'DONE (.*' $(DATA_BUILD)/$*.log || echo 'no verdict')," \
		"$$(grep -o 'process time.*' $(DATA_BUILD)/$*.log | grep -o '([0-9]*)' | tr -d '()' || \
		echo '?') s CPU"; \
	if [ $$status -ne 0 ]; then \
	  grep -E 'failed assertion|unreached|counterexample|ERROR|error:' $(DATA_BUILD)/$*.log \
	    $(DATA_BUILD)/$*/model/design.log 2> /dev/null | head -n 6; \
	fi; \
	exit $$status

formal-data-sim:
	@mkdir -p $(DATA_BUILD)/sim
	verilator --binary --timing --assert -Wall -Wno-fatal -fno-inline -j 2 \
		--x-assign unique --x-initial unique \
		-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
		--Mdir $(DATA_BUILD)/sim --top-module ppl_formal_data_tb -o ppl_formal_data_tb \
		$(DATA_SIM_SOURCES) > $(DATA_BUILD)/sim/build.log 2>&1 || \
		(cat $(DATA_BUILD)/sim/build.log; exit 1)
	$(DATA_BUILD)/sim/ppl_formal_data_tb +verilator+quiet +verilator+rand+reset+2 \
		+verilator+seed+$(DATA_SIM_SEED) > $(DATA_BUILD)/sim/run.log 2>&1; \
		status=$$?; cat $(DATA_BUILD)/sim/run.log; test $$status -eq 0 && \
		grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(DATA_BUILD)/sim/run.log | tail -n 1 | \
		grep -Eq '^[0-9]+ passed, 0 failed$$'
