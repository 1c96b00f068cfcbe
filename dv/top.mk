TOP_BUILD ?= $(BUILD)/top
TOP_BIN := $(TOP_BUILD)/Vppl_tb_top
TOP_JOBS ?= 8
TOP_BUILD_JOBS ?= 4
TOP_TB_FILES := \
	dv/tb/ppl_ref_pkg.sv \
	dv/tb/ppl_tb_if.sv \
	dv/tb/ppl_tb_pkg.sv \
	dv/tests/ppl_tests_pkg.sv \
	dv/tb/ppl_tb_perf_monitor.sv \
	dv/coverage/ppl_cov.sv \
	dv/tb/ppl_tb_top.sv
TOP_TB_DEPS := $(TOP_TB_FILES) $(wildcard dv/tb/ppl_tb_*.svh dv/tests/*.svh)
TOP_RTL_FILES := $(shell cat rtl/ppl_fft_top.f)
TOP_FILE_CASE := dv/tests/cases/file_jobs.txt

# test:seed, one run each, longest first
TOP_CASES := \
	dynamic_stress:117 \
	modes:118 \
	modes:218 \
	strides:119 \
	strides:219 \
	fence:120 \
	fence:220 \
	ring_resize:121 \
	sat_count:122 \
	stride_rate:123 \
	precoding_corners:115 \
	precoding_sizes:116 \
	precoding_sizes:216 \
	fft_sizes:101 \
	cover_scaling:131 \
	fft_sizes:201 \
	size_switch:102 \
	size_switch:202 \
	size_switch:302 \
	size_switch:402 \
	corners:103 \
	conjugate:104 \
	backpressure:105 \
	backpressure:205 \
	backpressure:305 \
	backpressure:405 \
	backpressure:505 \
	backpressure:605 \
	rejected:106 \
	rejected:206 \
	read_error:107 \
	read_error:207 \
	read_error:307 \
	drain_error:108 \
	drain_error:208 \
	record_error:109 \
	record_error:209 \
	ring_full:110 \
	ring_full:210 \
	reset:111 \
	reset:211 \
	reset:311 \
	in_place:141 \
	overlap_inputs:151 \
	twin_error:152 \
	interleaved_outputs:153 \
	status_race:161 \
	ring_indices:162 \
	ring_wrap:171 \
	fetch_limit:172 \
	reset_cut:173 \
	cring_ahead:174 \
	read_update:175 \
	reg_lanes:176 \
	driver_indices:181 \
	regs:112 \
	perf:113 \
	file:114

TOP_TESTS += test-top

.PHONY: build-top test-top

build-top: $(TOP_BIN)

# WIDTH: testbench arithmetic mixes int, longint and descriptor field widths
$(TOP_BIN): rtl/ppl_fft_top.f $(TOP_RTL_FILES) $(TOP_TB_DEPS) $(COV_STAMP)
	@mkdir -p $(TOP_BUILD)
	verilator --binary --timing --assert -j $(TOP_BUILD_JOBS) --timescale 1ns/1ps -Wno-WIDTH $(COV_VFLAGS) \
		--x-assign unique --x-initial unique \
		-Idv/tb -Idv/tests -f rtl/ppl_fft_top.f $(TOP_TB_FILES) \
		--top-module ppl_tb_top --Mdir $(TOP_BUILD) -o Vppl_tb_top

# Failing cases kept in the suite and listed in the README's known issues. Each must still fail,
# and a run of a listed test counts as known only when the line given for the test is its one
# error and the failure it ends on, so a new fault in the same test is never hidden.
TOP_KNOWN_ISSUES := stride_rate:123
TOP_KNOWN_FAILURE_stride_rate := output at stride 1, 3240 points: 810 beats in 811 cycles, below one beat a cycle
TOP_KNOWN_TESTS = $(sort $(foreach case,$(TOP_KNOWN_ISSUES),$(firstword $(subst :, ,$(case)))))

# verdict <test> <log> <listed> prints pass, known, or fail with its reason
top_verdict = \
	$(foreach test,$(TOP_KNOWN_TESTS),$(if $(TOP_KNOWN_FAILURE_$(test)),,$(error \
		TOP_KNOWN_ISSUES lists $(test) without a line in TOP_KNOWN_FAILURE_$(test)))) \
	verdict() { \
		name=$$1; log=$$2; listed=$$3; \
		case $$name in $(foreach test,$(TOP_KNOWN_TESTS),($(test)) known='$(TOP_KNOWN_FAILURE_$(test))';;) (*) known=;; esac; \
		result=$$(grep -E "^$$name: (PASS|FAIL)" $$log 2> /dev/null | tail -n 1); \
		errors=$$(grep -c '] error: ' $$log 2> /dev/null); \
		case "$$result" in "$$name: FAIL $$known"*) ends_known=1;; *) ends_known=0;; esac; \
		if [ "$$result" = "$$name: PASS" ]; then \
			if [ $$name = perf ] && ! grep -q '^perf budget: 0 violations' $$log; then \
				echo "fail $$(grep -m 1 '^perf budget' $$log || echo 'no perf budget line')"; \
			elif [ $$listed = 1 ]; then \
				echo "fail passes but is listed as a known issue"; \
			else \
				echo pass; \
			fi; \
		elif [ $$listed = 1 ] && [ -n "$$known" ] && [ "$$errors" = 1 ] && [ $$ends_known = 1 ] && \
			grep -q -F "] error: $$known" $$log; then \
			echo known; \
		else \
			[ -n "$$result" ] || result="no result line, $$(grep -m 1 -E '%Error|error' $$log 2>&1)"; \
			[ $$listed = 0 ] || result="not the known failure, $$errors errors, $$result"; \
			echo "fail $$result"; \
		fi; \
	}

# every run starts the design from random register contents, seeded like the test
# a run that stops without its result line reports the simulator's first error instead
test-top: build-top
	@rm -f $(TOP_BUILD)/*.result
	@printf '%s\n' $(TOP_CASES) | xargs -P $(TOP_JOBS) -n 1 sh -c ' \
		name=$${0%%:*}; seed=$${0##*:}; run=$(TOP_BUILD)/$$name.$$seed; \
		$(TOP_BIN) +TEST=$$name +SEED=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
			+IN=$(TOP_FILE_CASE) +OUT=$$run.out $(call cov_file,top_$${name}_$${seed}) > $$run.log 2>&1; \
		result=$$(grep -E "^$$name: (PASS|FAIL)" $$run.log | tail -n 1); \
		[ -n "$$result" ] || result="$$name: FAIL $$(grep -m 1 -E "%Error|error" $$run.log)"; \
		echo "$$result (seed $$seed)" | tee $$run.result'
	@$(top_verdict); passed=0; failed=0; known=0; \
	for case in $(TOP_CASES); do \
		name=$${case%%:*}; seed=$${case##*:}; \
		listed=0; for issue in $(TOP_KNOWN_ISSUES); do [ $$issue = $$case ] && listed=1; done; \
		verdict=$$(verdict $$name $(TOP_BUILD)/$$name.$$seed.log $$listed); \
		case $$verdict in \
			pass) passed=$$((passed + 1));; \
			known) known=$$((known + 1)); echo "known issue: $$(cat $(TOP_BUILD)/$$name.$$seed.result)";; \
			*) failed=$$((failed + 1)); echo "$$case: $${verdict#fail }";; \
		esac; \
	done; \
	echo "test-top: $$known known issues"; \
	for seed in $(patsubst perf:%,%,$(filter perf:%,$(TOP_CASES))); do \
		grep -h '^perf' $(TOP_BUILD)/perf.$$seed.log; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# every top-level test on SEEDS fresh seeds, outside CI, naming each failing test:seed
SEEDS ?= 4
REGRESS_TESTS = $(sort $(foreach case,$(TOP_CASES),$(firstword $(subst :, ,$(case)))))

.PHONY: regress

# a test of TOP_KNOWN_ISSUES is listed here whatever its seed, because the seeds are new
regress: build-top
	@mkdir -p $(TOP_BUILD)/regress
	@rm -f $(TOP_BUILD)/regress/*.log $(TOP_BUILD)/regress/*.out $(TOP_BUILD)/regress/cases
	@for name in $(REGRESS_TESTS); do \
		for run in $$(seq $(SEEDS)); do echo "$$name:$$(( $$(od -An -N4 -tu4 /dev/urandom) % 2000000000 + 1 ))"; done; \
	done > $(TOP_BUILD)/regress/cases
	@xargs -r -P $(TOP_JOBS) -n 1 sh -c ' \
		name=$${0%%:*}; seed=$${0##*:}; run=$(TOP_BUILD)/regress/$$name.$$seed; \
		$(TOP_BIN) +TEST=$$name +SEED=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
			+IN=$(TOP_FILE_CASE) +OUT=$$run.out > $$run.log 2>&1' < $(TOP_BUILD)/regress/cases
	@$(top_verdict); runs=0; passed=0; failed=0; known=0; \
	while read -r case; do \
		name=$${case%%:*}; seed=$${case##*:}; runs=$$((runs + 1)); \
		listed=0; for test in $(TOP_KNOWN_TESTS); do [ $$test = $$name ] && listed=1; done; \
		verdict=$$(verdict $$name $(TOP_BUILD)/regress/$$name.$$seed.log $$listed); \
		case $$verdict in \
			pass) passed=$$((passed + 1));; \
			known) known=$$((known + 1)); echo "known issue: $$case";; \
			*) failed=$$((failed + 1)); echo "$$case: $${verdict#fail }";; \
		esac; \
	done < $(TOP_BUILD)/regress/cases; \
	echo "$$runs runs, $$passed passed, $$known known issues, $$failed failed, test:seed list in $(TOP_BUILD)/regress/cases"; \
	test $$runs -gt 0 && test $$failed -eq 0
