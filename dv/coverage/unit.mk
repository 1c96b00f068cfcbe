COVERAGE ?= 1
COV_DIR := $(BUILD)/cov
COV_EXCLUDE := dv/coverage/exclusions.tsv
COV_REPORT := dv/coverage/ppl_cov_report.py
COV_LIMIT := 90

# every test build reads these, including the sub-make of the buffer tests
ifneq ($(COVERAGE),)
COV_VFLAGS := --coverage-line --coverage-user
COV_DATA := $(COV_DIR)/data
else
COV_VFLAGS :=
COV_DATA :=
endif
export COV_VFLAGS COV_DATA

cov_file = $(if $(COV_DATA),+verilator+coverage+file+$(COV_DATA)/$(1).dat)

# Binaries that make keeps between runs depend on this file, which changes only when the
# instrumentation is switched, so a build with the other setting is never reused.
COV_STAMP := $(COV_DIR)/instrumented
$(shell mkdir -p $(COV_DIR) $(COV_DATA); echo '$(COV_VFLAGS)' | cmp -s - $(COV_STAMP) || \
	echo '$(COV_VFLAGS)' > $(COV_STAMP))

# one data file per simulation run of the unit and top-level suites
COV_RUNS = \
	$(foreach seed,$(ADDR_SEEDS),addr_$(seed)) \
	$(foreach name,sram sram_macros sram_macros_reduced pool pool_reduced load drain,buffers_$(name)) \
	compute dma datapath \
	$(foreach test,$(FRONT_TESTS),$(foreach seed,$(FRONT_SEEDS),front_$(test)_$(seed))) \
	$(foreach seed,$(PARTS_SEEDS),parts_$(seed)) \
	$(foreach case,$(TOP_CASES),top_$(subst :,_,$(case)))

# the clock of this make, so data left by an earlier run is never merged
COV_START := $(shell date +%s)

.PHONY: coverage

# The suite runs as a sub-make with -k, so a failing test still leaves the figures of the others.
coverage:
	@test -n "$(COV_DATA)" || { echo "coverage: COVERAGE is cleared, so no test writes data"; exit 1; }
	@status=0; \
	$(MAKE) --no-print-directory -k test || status=1; \
	python3 $(COV_REPORT) --start $(COV_START) --limit $(COV_LIMIT) --exclude $(COV_EXCLUDE) \
		--work $(COV_DIR) $(foreach run,$(COV_RUNS),$(COV_DATA)/$(run).dat) || status=1; \
	exit $$status
