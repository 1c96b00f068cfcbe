ADDR_BUILD := $(BUILD)/addr
ADDR_SEEDS := 1 2

# the count line of the testbench and the items that must reach their plan
ADDR_ITEMS := items closed,plans compared,map entries compared,groups compared

ADDR_SOURCES := \
  rtl/ppl_pkg.sv \
  rtl/ppl_size_rom_pkg.sv \
  rtl/ppl_plan_pkg.sv \
  rtl/ppl_plan.sv \
  rtl/ppl_bank_map.sv \
  rtl/ppl_addr_gen.sv \
  dv/tb/ppl_ref_pkg.sv \
  dv/unit/addr/tb_addr.sv

.PHONY: test-addr
test-addr:
	mkdir -p $(ADDR_BUILD)
	verilator --binary --timing --assert -Wno-WIDTH -j $(JOBS) $(COV_VFLAGS) -Mdir $(ADDR_BUILD)/obj \
	  --top-module tb_addr -o tb_addr $(ADDR_SOURCES) > $(ADDR_BUILD)/build.log
	for seed in $(ADDR_SEEDS); do \
	  log=$(ADDR_BUILD)/tb_addr_$$seed.log; \
	  $(ADDR_BUILD)/obj/tb_addr +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+quiet $(call cov_file,addr_$$seed) > $$log 2>&1; \
	  status=$$?; \
	  cat $$log; \
	  awk -v name=addr -v items='$(ADDR_ITEMS)' -f dv/unit/result.awk $$log || exit 1; \
	  test $$status -eq 0 || exit 1; \
	done

UNIT_TESTS += test-addr
