# unit tests of the sample buffers, the load and the drain

UNIT_TESTS += test-buffers

BUFFERS_MK := $(lastword $(MAKEFILE_LIST))

BUFFERS_DIR := dv/unit/buffers
BUFFERS_BUILD := $(or $(BUILD),build)/buffers
BUFFERS_SEED ?= 7

# the generated C++ is compiled without optimisation, which halves the build and costs little run time
BUFFERS_VERILATOR := verilator --binary --timing --assert -Wno-fatal -j $(JOBS) $(COV_VFLAGS) --x-assign unique \
	--x-initial unique -Irtl -I$(BUFFERS_DIR) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
	-MAKEFLAGS OPT_GLOBAL=-O0
BUFFERS_RUN_FLAGS := +verilator+seed+$(BUFFERS_SEED) +verilator+rand+reset+2

BUFFERS_POOL_FILES := rtl/ppl_pkg.sv rtl/ppl_sram_sp.sv rtl/ppl_buffer_pool_bank.sv \
	rtl/ppl_buffer_pool.sv
BUFFERS_LOAD_FILES := $(shell cat $(BUFFERS_DIR)/load.f)
BUFFERS_DRAIN_FILES := $(shell cat $(BUFFERS_DIR)/drain.f)
BUFFERS_MACRO_FILES := syn/macros/fakeram7_256x32.sv syn/macros/fakeram_512x8.sv \
	syn/macros/fakeram_64x20.sv

# the reduced layout of the pool, the only other depth that ppl_sram_sp maps onto macros
BUFFERS_REDUCED_DEPTH := 64

# the count line of each testbench and the items that must reach their plan
BUFFERS_SRAM_ITEMS := reads compared
BUFFERS_POOL_ITEMS := scenarios closed,reads checked,comparisons made
BUFFERS_LOAD_ITEMS := scenarios closed,jobs compared,words checked
BUFFERS_DRAIN_ITEMS := scenarios closed,results compared,samples checked,holds compared

# Build one testbench into build/buffers/<folder>, run it and require its planned counts and a
# summary with no failure. The arguments are the folder, top, sources, Verilator options, the
# name on the count line and the items of that line.
define buffers_test
	@mkdir -p $(BUFFERS_BUILD)/$(1)
	$(BUFFERS_VERILATOR) $(4) --Mdir $(BUFFERS_BUILD)/$(1) --top-module $(2) -o $(2) $(3) \
		> $(BUFFERS_BUILD)/$(1)/build.log 2>&1 || (cat $(BUFFERS_BUILD)/$(1)/build.log; exit 1)
	$(BUFFERS_BUILD)/$(1)/$(2) $(BUFFERS_RUN_FLAGS) \
		$(if $(COV_DATA),+verilator+coverage+file+$(COV_DATA)/buffers_$(1).dat) > $(BUFFERS_BUILD)/$(1)/run.log 2>&1; \
		status=$$?; cat $(BUFFERS_BUILD)/$(1)/run.log; \
		awk -v name=$(5) -v items='$(6)' -f dv/unit/result.awk $(BUFFERS_BUILD)/$(1)/run.log && \
		test $$status -eq 0
endef

.PHONY: test-buffers test-buffers-sram test-buffers-sram-macros test-buffers-pool \
	test-buffers-load test-buffers-drain test-buffers-sram-macros-reduced test-buffers-pool-reduced

# The builds are independent, so they run side by side in the job slots of the calling make.
# JOBS is passed on because this make reads no other file.
test-buffers:
	$(MAKE) -f $(BUFFERS_MK) --no-print-directory BUILD=$(BUILD) JOBS=$(JOBS) test-buffers-sram test-buffers-sram-macros \
		test-buffers-pool test-buffers-load test-buffers-drain test-buffers-sram-macros-reduced \
		test-buffers-pool-reduced

test-buffers-sram:
	$(call buffers_test,sram,tb_sram,rtl/ppl_sram_sp.sv $(BUFFERS_DIR)/tb_sram.sv,,sram,$(BUFFERS_SRAM_ITEMS))

test-buffers-sram-macros:
	$(call buffers_test,sram_macros,tb_sram,$(BUFFERS_MACRO_FILES) rtl/ppl_sram_sp.sv \
		$(BUFFERS_DIR)/tb_sram.sv,-DSYNTHESIS,sram,$(BUFFERS_SRAM_ITEMS))

test-buffers-pool:
	$(call buffers_test,pool,tb_buffer_pool,$(BUFFERS_POOL_FILES) \
		$(BUFFERS_DIR)/tb_buffer_pool.sv,,pool,$(BUFFERS_POOL_ITEMS))

test-buffers-sram-macros-reduced:
	$(call buffers_test,sram_macros_reduced,tb_sram,$(BUFFERS_MACRO_FILES) rtl/ppl_sram_sp.sv \
		$(BUFFERS_DIR)/tb_sram.sv,-DSYNTHESIS -GDepth=$(BUFFERS_REDUCED_DEPTH),sram,$(BUFFERS_SRAM_ITEMS))

test-buffers-pool-reduced:
	$(call buffers_test,pool_reduced,tb_buffer_pool,$(BUFFERS_POOL_FILES) \
		$(BUFFERS_DIR)/tb_buffer_pool.sv,-GDepth=$(BUFFERS_REDUCED_DEPTH),pool,$(BUFFERS_POOL_ITEMS))

test-buffers-load:
	$(call buffers_test,load,tb_load,$(BUFFERS_LOAD_FILES) $(BUFFERS_DIR)/buffers_ref_pkg.sv \
		$(BUFFERS_DIR)/tb_load.sv,,load,$(BUFFERS_LOAD_ITEMS))

test-buffers-drain:
	$(call buffers_test,drain,tb_drain,$(BUFFERS_DRAIN_FILES) $(BUFFERS_DIR)/buffers_ref_pkg.sv \
		$(BUFFERS_DIR)/tb_drain.sv,,drain,$(BUFFERS_DRAIN_ITEMS))
