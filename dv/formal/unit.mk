FORMAL_MK := $(lastword $(MAKEFILE_LIST))
BUILD ?= build
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS ?= 4

FORMAL_SIZES := 12 24 36 48 60 72 96 108 120 128
FORMAL_PASS_TASKS := n12_p0 n12_p1 n24_p0 n24_p1 n36_p0 n36_p1 n36_p2 n48_p0 n48_p1 n48_p2 \
	n60_p0 n60_p1 n60_p2 n72_p0 n72_p1 n72_p2 n96_p0 n96_p1 n96_p2 n108_p0 n108_p1 n108_p2 \
	n108_p3 n120_p0 n120_p1 n120_p2 n128_p0 n128_p1 n128_p2
FORMAL_STALL_TASKS := load_stall_n12 drain_stall_n12 drain_stall_n36
FORMAL_DMA_TASKS := read write bursts samples_s1 samples_s2 samples_s3 samples_s4 samples_wide
FORMAL_PROOFS := $(addprefix formal-bank-n,$(FORMAL_SIZES)) \
	$(addprefix formal-pass-,$(FORMAL_PASS_TASKS)) \
	$(addprefix formal-map-load_n,$(FORMAL_SIZES)) \
	$(addprefix formal-map-drain_n,$(FORMAL_SIZES)) \
	$(addprefix formal-map-,$(FORMAL_STALL_TASKS)) \
	formal-pool-ownership $(addprefix formal-dma-,$(FORMAL_DMA_TASKS))

FORMAL_SIM_SOURCES := rtl/ppl_pkg.sv rtl/ppl_size_rom_pkg.sv rtl/ppl_plan_pkg.sv \
	rtl/ppl_bank_map.sv rtl/ppl_addr_gen.sv rtl/ppl_digit_reverse.sv rtl/ppl_load_map.sv \
	rtl/ppl_fifo.sv rtl/ppl_drain_index.sv rtl/ppl_sram_sp.sv rtl/ppl_buffer_pool_bank.sv \
	rtl/ppl_buffer_pool.sv rtl/ppl_dma_arbiter.sv rtl/ppl_dma_split.sv rtl/ppl_dma_read.sv \
	rtl/ppl_dma_write.sv rtl/ppl_dma.sv $(FORMAL_DIR)/ppl_formal_ref_pkg.sv \
	$(FORMAL_DIR)/ppl_formal_bank.sv $(FORMAL_DIR)/ppl_formal_pass.sv \
	$(FORMAL_DIR)/ppl_formal_load.sv $(FORMAL_DIR)/ppl_formal_drain.sv \
	$(FORMAL_DIR)/ppl_formal_pool.sv $(FORMAL_DIR)/ppl_formal_dma.sv \
	$(FORMAL_DIR)/ppl_formal_tb.sv

# run one sby task and print its verdict, sby exits nonzero on a failed, unknown or timed-out proof
define formal_run
	@mkdir -p $(FORMAL_BUILD)
	@TMPDIR=/tmp sby -f -d $(FORMAL_BUILD)/$(1)_$(3) $(FORMAL_DIR)/$(2) $(3) \
		> $(FORMAL_BUILD)/$(1)_$(3).log 2>&1; \
	status=$$?; \
	echo "$(1) $(3): $$(grep -o 'DONE (.*' $(FORMAL_BUILD)/$(1)_$(3).log || echo 'no verdict')"; \
	if [ $$status -ne 0 ]; then \
	  grep -E 'failed assertion|counterexample|ERROR|error:' $(FORMAL_BUILD)/$(1)_$(3).log \
	    $(FORMAL_BUILD)/$(1)_$(3)/model/design.log 2> /dev/null | head -n 6; \
	fi; \
	exit $$status
endef

.PHONY: formal formal-proofs formal-sim formal-force

# proofs side by side, every one of them even when an earlier one fails, then the simulation
formal:
	@status=0; \
	$(MAKE) -f $(FORMAL_MK) --no-print-directory -k -j$(FORMAL_JOBS) formal-proofs || status=1; \
	$(MAKE) -f $(FORMAL_MK) --no-print-directory formal-sim || status=1; \
	exit $$status

formal-proofs: $(FORMAL_PROOFS)

formal-force:

formal-bank-n%: formal-force
	$(call formal_run,bank,ppl_bank.sby,n$*)

formal-pass-%: formal-force
	$(call formal_run,pass,ppl_pass.sby,$*)

formal-map-%: formal-force
	$(call formal_run,map,ppl_map.sby,$*)

formal-pool-%: formal-force
	$(call formal_run,pool,ppl_pool.sby,$*)

formal-dma-%: formal-force
	$(call formal_run,dma,ppl_dma.sby,$*)

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim
	verilator --binary --timing --assert -Wall -Wno-fatal -fno-inline -j $(FORMAL_JOBS) \
		-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
		--Mdir $(FORMAL_BUILD)/sim --top-module ppl_formal_tb -o ppl_formal_tb \
		$(FORMAL_SIM_SOURCES) > $(FORMAL_BUILD)/sim/build.log 2>&1 || \
		(cat $(FORMAL_BUILD)/sim/build.log; exit 1)
	$(FORMAL_BUILD)/sim/ppl_formal_tb +verilator+quiet > $(FORMAL_BUILD)/sim/run.log 2>&1; \
		status=$$?; cat $(FORMAL_BUILD)/sim/run.log; test $$status -eq 0 && \
		grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(FORMAL_BUILD)/sim/run.log | tail -n 1 | \
		grep -Eq '^[0-9]+ passed, 0 failed$$'

include $(FORMAL_DIR)/data.mk
