# unit test of the compute stage with the buffer pool

UNIT_TESTS += test-compute

COMPUTE_BUILD := $(BUILD)/compute
COMPUTE_SEED ?= 11
COMPUTE_JOBS ?= $(JOBS)

# the count line of the testbench, the items that must reach their plan and those that must
# equal it
COMPUTE_ITEMS := jobs compared,result checks,design checks,gap checks,reset phase checks,model checks
COMPUTE_EXACT := jobs compared,result checks,design checks,model checks

# Submodules are found by name in rtl/, so only the packages are listed. The C++ is built
# without optimisation because compiling it takes far longer than the run. The line that
# Verilator prints at the finish is left out of the log shown.
COMPUTE_FILES := rtl/ppl_pkg.sv rtl/ppl_twiddle_rom_pkg.sv rtl/ppl_size_rom_pkg.sv \
	rtl/ppl_plan_pkg.sv dv/unit/compute/tb_compute.sv

.PHONY: test-compute

test-compute:
	@mkdir -p $(COMPUTE_BUILD)
	verilator --binary -j $(COMPUTE_JOBS) $(COV_VFLAGS) --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
		-y rtl --Mdir $(COMPUTE_BUILD) --top-module tb_compute -o tb_compute $(COMPUTE_FILES) \
		-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
		> $(COMPUTE_BUILD)/build.log 2>&1 || (cat $(COMPUTE_BUILD)/build.log; exit 1)
	$(COMPUTE_BUILD)/tb_compute +verilator+seed+$(COMPUTE_SEED) +verilator+rand+reset+2 +verilator+quiet \
		$(call cov_file,compute) > $(COMPUTE_BUILD)/run.log 2>&1; status=$$?; grep -v '^- ' $(COMPUTE_BUILD)/run.log; \
		awk -v name=compute -v items='$(COMPUTE_ITEMS)' -v exact='$(COMPUTE_EXACT)' -f dv/unit/result.awk $(COMPUTE_BUILD)/run.log && \
		test $$status -eq 0
