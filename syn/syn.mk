SYN_WORK := $(abspath $(BUILD)/syn)
SYN_FLOW := $(MAKE) --no-print-directory -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) PROJECT_ROOT=$(CURDIR) NUM_CORES=$(JOBS)

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth
	set -o pipefail; \
	LIB_FILES="$$($(SYN_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	DATABASE=$(SYN_WORK)/results/asap7/poplar_fft/base/1_synth.odb \
	SDC=$(abspath syn/ppl_fft_top.sdc) \
	openroad -no_init -exit syn/report.tcl | tee $(SYN_WORK)/timing.txt
	@awk '/^synth: (rst_ni )?worst slack/ { \
		if (!match($$0, /^synth: (worst slack -?[0-9]+\.[0-9]+ ps|rst_ni worst slack -?[0-9]+\.[0-9]+ ps setup, -?[0-9]+\.[0-9]+ ps hold) at the slow corner$$/)) { \
			print "synth: unparsed slack line: " $$0; bad = 1 } \
		else if ($$1 $$2 $$3 == "synth:worstslack") { worst++; if ($$4 ~ /^-/) { print "synth: negative worst slack " $$4 " ps"; bad = 1 } } \
		else { reset++; if ($$5 ~ /^-/) { print "synth: negative rst_ni slack " $$5 " ps"; bad = 1 } } } \
		END { if (worst != 1 || reset != 1) { print "synth: expected one worst slack and one rst_ni line, found " worst + 0 " and " reset + 0; bad = 1 } \
			exit bad }' $(SYN_WORK)/timing.txt

# layout unit by unit, each in its own work folder
PNR_UNITS ?= ppl_job_queue ppl_dma ppl_regs ppl_plan ppl_completion \
	ppl_buffer_pool_bank ppl_buffer_pool_reduced \
	ppl_load_window_reduced ppl_load_map ppl_twiddle ppl_butterfly_cmul ppl_butterfly_kernel \
	ppl_addr_gen ppl_drain_window_reduced ppl_drain_index
PNR_WORK = $(abspath $(BUILD)/pnr/$(1))
PNR_FLOW = $(MAKE) --no-print-directory -C $(call PNR_WORK,$(1)) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/pnr/config.mk) PROJECT_ROOT=$(CURDIR) NUM_CORES=$(JOBS) \
	PNR_UNIT=$(1) $(PNR_ARGS_$(1))

# the buffer pool is mostly macros, so its core is sized for their channels, and
# routability inflation is off because it kept reverting between the macro rows
PNR_ARGS_ppl_buffer_pool = CORE_UTILIZATION=25 PLACE_DENSITY=0.45 GPL_ROUTABILITY_DRIVEN=0

# small units with wide struct ports need a die whose edge holds their pins
PNR_PIN_BOUND = ppl_plan ppl_regs ppl_completion ppl_butterfly_cmul ppl_buffer_pool_bank
$(foreach unit,$(PNR_PIN_BOUND),$(eval PNR_ARGS_$(unit) = CORE_UTILIZATION=20))

# The complex multiplier takes its operands, twiddle and leg controls from registers of
# ppl_butterfly at most two gates away, so its inputs get a register's share of the period
# and the first partial products keep the rest.
PNR_ARGS_ppl_butterfly_cmul += PNR_INPUT_SHARE=0.15

# The twiddle tables are replicated per port in logic and are dense, and the detailed router
# did not converge at 45 % and 0.60, so the unit gets a looser die.
PNR_ARGS_ppl_twiddle = CORE_UTILIZATION=30 PLACE_DENSITY=0.45

# Hold is repaired before detailed routing with no margin, and the routed kernel then missed
# WC hold by 1.6 ps on one input, so its repair aims 15 ps above zero.
PNR_ARGS_ppl_butterfly_kernel = HOLD_SLACK_MARGIN=15

# The detailed router of the full pool needs more than the 24 GB of the machines here, so
# PNR_UNITS holds one bank and a pool of 64 words a bank on fakeram_64x20 macros, which keeps
# the crossbars and the read return of all four buffers. The full pool runs only by name.
PNR_SPARE_UNITS = ppl_buffer_pool ppl_load_window ppl_drain_window
# ports 0 and 2 write, as in the pool
PNR_ARGS_ppl_buffer_pool_bank += VERILOG_TOP_PARAMS='WritePorts 5'
# The bank's inputs reach the macro pins through one select, against a 50 ps macro hold time,
# and the routed bank missed BC hold by 4.7 ps with no repair margin, so its repair aims 15 ps above zero.
PNR_ARGS_ppl_buffer_pool_bank += HOLD_SLACK_MARGIN=15
PNR_ARGS_ppl_buffer_pool_reduced = $(PNR_ARGS_ppl_buffer_pool) VERILOG_TOP_PARAMS='Depth 64'

# The load and drain windows are also too large to route here, so PNR_UNITS holds them at
# 10 rows and 32 slots, which keep the bank pick, the crossbar and the retire logic.
PNR_ARGS_ppl_load_window_reduced = VERILOG_TOP_PARAMS='Rows 10'
PNR_ARGS_ppl_drain_window_reduced = VERILOG_TOP_PARAMS='Slots 32'
# At 45 % and 0.60 the reduced drain window's detailed router ended its first iteration with
# 14,628 violations on M2 and M3 usage near 50 %, so it gets a looser die, as the twiddle unit does.
PNR_ARGS_ppl_drain_window_reduced += CORE_UTILIZATION=30 PLACE_DENSITY=0.45
# the load stage builds its window with 20 rows
PNR_ARGS_ppl_load_window = VERILOG_TOP_PARAMS='Rows 20'

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS) $(PNR_SPARE_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	syn/pnr/table.sh $(abspath $(BUILD)/pnr) $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS) $(PNR_SPARE_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(call PNR_WORK,$*)
	/usr/bin/time -v -o $(call PNR_WORK,$*)/time.txt $(call PNR_FLOW,$*) finish

# the layout table over every unit with a finished run; a missing or unparsed report fails
.PHONY: pnr-table
pnr-table:
	syn/pnr/table.sh $(abspath $(BUILD)/pnr) $(PNR_UNITS)
