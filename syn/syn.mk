SYN_WORK := $(abspath $(BUILD)/syn)
SYN_FLOW := $(MAKE) --no-print-directory -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) PROJECT_ROOT=$(CURDIR) NUM_CORES=$(JOBS)

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth
	LIB_FILES="$$($(SYN_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	DATABASE=$(SYN_WORK)/results/asap7/poplar_fft/base/1_synth.odb \
	SDC=$(abspath syn/ppl_fft_top.sdc) \
	openroad -no_init -exit syn/report.tcl | tee $(SYN_WORK)/timing.txt
	@grep -q '^synth: worst slack' $(SYN_WORK)/timing.txt
