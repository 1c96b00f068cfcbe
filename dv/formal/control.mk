CONTROL_MK := $(lastword $(MAKEFILE_LIST))
BUILD ?= build
CONTROL_DIR := dv/formal
CONTROL_BUILD := $(BUILD)/formal-control
CONTROL_JOBS ?= 4

CONTROL_TASKS := completion_ring completion_order completion_progress queue_order \
	queue_progress fence fence_cover
CONTROL_TASKS += queue_credit queue_credit_cover

CONTROL_SIM_SOURCES := rtl/ppl_pkg.sv rtl/ppl_size_rom_pkg.sv rtl/ppl_plan_pkg.sv \
	rtl/ppl_bank_map.sv rtl/ppl_digit_reverse.sv rtl/ppl_fifo.sv rtl/ppl_load_map.sv \
	rtl/ppl_load_window.sv rtl/ppl_load.sv rtl/ppl_completion.sv rtl/ppl_job_queue_check.sv \
	rtl/ppl_job_queue.sv $(CONTROL_DIR)/ppl_formal_ref_pkg.sv \
	$(CONTROL_DIR)/ppl_formal_order_records.sv $(CONTROL_DIR)/ppl_formal_order_completion.sv \
	$(CONTROL_DIR)/ppl_formal_order_queue.sv $(CONTROL_DIR)/ppl_formal_order_fence.sv \
	$(CONTROL_DIR)/ppl_formal_control_tb.sv

.PHONY: formal formal-control formal-control-proofs formal-control-sim

formal: formal-control

# every proof even when one fails, then the simulation
formal-control:
	@status=0; \
	$(MAKE) -f $(CONTROL_MK) --no-print-directory -k -j$(CONTROL_JOBS) formal-control-proofs || \
		status=1; \
	$(MAKE) -f $(CONTROL_MK) --no-print-directory formal-control-sim || status=1; \
	exit $$status

formal-control-proofs: $(addprefix formal-control-,$(CONTROL_TASKS))

# sby exits nonzero on a failed, undecided or timed-out task
formal-control-%:
	@mkdir -p $(CONTROL_BUILD)
	@TMPDIR=/tmp sby -f -d $(CONTROL_BUILD)/$* $(CONTROL_DIR)/ppl_order.sby $* \
		> $(CONTROL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	echo "control $*: $$(grep -o 'DONE (.*' $(CONTROL_BUILD)/$*.log || echo 'no verdict')," \
		"$$(grep -o 'process time.*' $(CONTROL_BUILD)/$*.log | grep -o '([0-9]*)' | tr -d '()' || \
		echo '?') s CPU"; \
	if [ $$status -ne 0 ]; then \
	  grep -E 'failed assertion|unreached|counterexample|ERROR|error:' $(CONTROL_BUILD)/$*.log \
	    $(CONTROL_BUILD)/$*/model/design.log 2> /dev/null | head -n 6; \
	fi; \
	exit $$status

# A job and two fetches need desc_prefetch 3, the smallest queue in which a dropped fetch can end
# as a job leaves. ppl_order.sby keeps desc_prefetch 2, so these tasks write their own file.
define CONTROL_CREDIT_SBY
[tasks]
queue_credit
queue_credit_cover

[options]
queue_credit: mode bmc
queue_credit: depth 22
queue_credit_cover: mode cover
queue_credit_cover: depth 16
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_order_queue -G Prefetch=3 ppl_pkg.sv ppl_fifo.sv ppl_job_queue_check.sv ppl_job_queue.sv ppl_formal_order_queue.sv
prep -top ppl_formal_order_queue
check -assert
memory_map
setundef -undriven -anyseq
opt -fast

[files]
rtl/ppl_pkg.sv
rtl/ppl_fifo.sv
rtl/ppl_job_queue_check.sv
rtl/ppl_job_queue.sv
dv/formal/ppl_formal_order_queue.sv
endef
export CONTROL_CREDIT_SBY

formal-control-queue_credit formal-control-queue_credit_cover: formal-control-%:
	@mkdir -p $(CONTROL_BUILD)
	@printf '%s\n' "$$CONTROL_CREDIT_SBY" > $(CONTROL_BUILD)/queue_credit.sby
	@TMPDIR=/tmp sby -f -d $(CONTROL_BUILD)/$* $(CONTROL_BUILD)/queue_credit.sby $* \
		> $(CONTROL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	echo "control $*: $$(grep -o 'DONE (.*' $(CONTROL_BUILD)/$*.log || echo 'no verdict')," \
		"$$(grep -o 'process time.*' $(CONTROL_BUILD)/$*.log | grep -o '([0-9]*)' | tr -d '()' || \
		echo '?') s CPU"; \
	if [ $$status -ne 0 ]; then \
	  grep -E 'failed assertion|unreached|counterexample|ERROR|error:' $(CONTROL_BUILD)/$*.log \
	    $(CONTROL_BUILD)/$*/model/design.log 2> /dev/null | head -n 6; \
	fi; \
	exit $$status

formal-control-sim:
	@mkdir -p $(CONTROL_BUILD)/sim
	verilator --binary --timing --assert -Wall -Wno-fatal -fno-inline -j 2 \
		-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
		--Mdir $(CONTROL_BUILD)/sim --top-module ppl_formal_control_tb -o ppl_formal_control_tb \
		$(CONTROL_SIM_SOURCES) > $(CONTROL_BUILD)/sim/build.log 2>&1 || \
		(cat $(CONTROL_BUILD)/sim/build.log; exit 1)
	$(CONTROL_BUILD)/sim/ppl_formal_control_tb +verilator+quiet > $(CONTROL_BUILD)/sim/run.log 2>&1; \
		status=$$?; cat $(CONTROL_BUILD)/sim/run.log; test $$status -eq 0 && \
		grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CONTROL_BUILD)/sim/run.log | tail -n 1 | \
		grep -Eq '^[0-9]+ passed, 0 failed$$'
