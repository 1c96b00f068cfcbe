PARTS_BUILD := $(BUILD)/parts
PARTS_SEEDS := 1 2

# the count line of the testbench, every item of it held exactly to its plan
PARTS_ITEMS := range groups driven,ranges compared,shifts compared,peak beats driven,peaks compared

PARTS_SOURCES := \
  rtl/ppl_pkg.sv \
  rtl/ppl_bfp_range.sv \
  rtl/ppl_bfp_out_shift.sv \
  rtl/ppl_drain_peak.sv \
  dv/unit/parts/tb_parts.sv

.PHONY: test-parts
test-parts:
	mkdir -p $(PARTS_BUILD)
	verilator --binary --timing --assert -Wno-fatal $(COV_VFLAGS) -Mdir $(PARTS_BUILD)/obj \
	  --top-module tb_parts -o tb_parts $(PARTS_SOURCES) > $(PARTS_BUILD)/build.log 2>&1 \
	  || { cat $(PARTS_BUILD)/build.log; exit 1; }
	for seed in $(PARTS_SEEDS); do \
	  log=$(PARTS_BUILD)/tb_parts_$$seed.log; \
	  $(PARTS_BUILD)/obj/tb_parts +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call cov_file,parts_$$seed) > $$log 2>&1; \
	  status=$$?; \
	  grep -v '^- ' $$log; \
	  awk -v name=parts -v items='$(PARTS_ITEMS)' -v exact='$(PARTS_ITEMS)' -f dv/unit/result.awk $$log || exit 1; \
	  test $$status -eq 0 || exit 1; \
	  grep -v '^- ' $$log | tail -n 1 | grep -Eq '^[1-9][0-9]* passed, 0 failed$$' || exit 1; \
	done

UNIT_TESTS += test-parts
