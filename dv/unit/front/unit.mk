FRONT_BUILD := $(BUILD)/front
FRONT_SEEDS := 1 2
FRONT_TESTS := fifo regs job_queue completion
FRONT_JOBS ?= $(JOBS)
FRONT_RTL := \
  rtl/ppl_pkg.sv \
  rtl/ppl_fifo.sv \
  rtl/ppl_regs.sv \
  rtl/ppl_job_queue_check.sv \
  rtl/ppl_job_queue.sv \
  rtl/ppl_completion.sv

# the count line of each testbench, its items and those that must equal their plan
FRONT_NAME_fifo := fifo
FRONT_ITEMS_fifo := cycles compared,words compared
FRONT_EXACT_fifo := cycles compared
FRONT_NAME_regs := regs
FRONT_ITEMS_regs := directed accesses closed,random operations closed,responses compared
FRONT_EXACT_regs := directed accesses closed,random operations closed
FRONT_NAME_job_queue := job queue
FRONT_ITEMS_job_queue := directed jobs compared,random jobs compared,random cycles run
FRONT_EXACT_job_queue := $(FRONT_ITEMS_job_queue)
FRONT_NAME_completion := completion
FRONT_ITEMS_completion := records compared,pulses compared
FRONT_EXACT_completion := $(FRONT_ITEMS_completion)
front_close := )
front_plan = case $$test in $(foreach test,$(FRONT_TESTS),$(test)$(front_close) name='$(FRONT_NAME_$(test))'; \
  items='$(FRONT_ITEMS_$(test))'; exact='$(FRONT_EXACT_$(test))';;) *) name=; items=; exact=;; esac

FRONT_VFLAGS := --binary --timing --assert --timescale 1ns/100ps -Wno-fatal -Wno-lint \
  --x-assign unique --x-initial unique -j $(FRONT_JOBS) -Idv/unit/front $(COV_VFLAGS)

$(FRONT_BUILD)/%/sim: dv/unit/front/tb_ppl_%.sv dv/unit/front/tb_ppl_check.svh $(FRONT_RTL) $(COV_STAMP)
	mkdir -p $(FRONT_BUILD)/$*
	verilator $(FRONT_VFLAGS) --top-module tb_ppl_$* -Mdir $(FRONT_BUILD)/$* -o sim \
	  $(FRONT_RTL) $< > $(FRONT_BUILD)/$*/build.log 2>&1 || (tail -n 20 $(FRONT_BUILD)/$*/build.log; exit 1)

.PHONY: test-front
test-front: $(foreach test,$(FRONT_TESTS),$(FRONT_BUILD)/$(test)/sim)
	@status=0; passed=0; failed=0; \
	for test in $(FRONT_TESTS); do \
	  $(front_plan); \
	  for seed in $(FRONT_SEEDS); do \
	    log=$(FRONT_BUILD)/$$test/seed_$$seed.log; \
	    $(FRONT_BUILD)/$$test/sim +verilator+seed+$$seed +verilator+rand+reset+2 \
	      +verilator+quiet $(call cov_file,front_$${test}_$${seed}) > $$log 2>&1 || status=1; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	    if [ -z "$$line" ]; then status=1; line="0 passed, 1 failed"; tail -n 5 $$log; fi; \
	    test "$${line%% passed*}" -gt 0 || status=1; \
	    grep '^FAIL' $$log | head -n 10; \
	    grep "^$$name: " $$log; \
	    awk -v name="$$name" -v items="$$items" -v exact="$$exact" -f dv/unit/result.awk $$log || status=1; \
	    echo "front $$test seed $$seed: $$line"; \
	    passed=$$((passed + $${line%% passed*})); \
	    count=$${line#*, }; failed=$$((failed + $${count%% failed})); \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$status -eq 0 && test $$failed -eq 0

# one testbench alone (test-front-regs)
.PHONY: $(addprefix test-front-,$(FRONT_TESTS))
$(addprefix test-front-,$(FRONT_TESTS)): test-front-%:
	@$(MAKE) --no-print-directory test-front FRONT_TESTS=$*

UNIT_TESTS += test-front
