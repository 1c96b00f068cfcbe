GLS_WORK := $(BUILD)/gls
GLS_NETLIST := $(BUILD)/syn/results/asap7/poplar_fft/base/1_2_yosys.v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS := $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_MACROS := syn/macros/fakeram7_256x32.sv syn/macros/fakeram_512x8.sv
GLS_SIM := $(GLS_WORK)/ppl_gls_tb.vvp
GLS_VECTOR_BIN := $(GLS_WORK)/vectors/Vppl_gls_vectors
GLS_VECTORS := $(GLS_WORK)/jobs.txt
GLS_VECTOR_SOURCES := dv/tb/ppl_ref_pkg.sv rtl/ppl_pkg.sv dv/gls/ppl_gls_pkg.sv dv/gls/ppl_gls_vectors.sv
GLS_TB := dv/gls/ppl_gls_pkg.sv dv/gls/ppl_gls_tb.sv
GLS_TESTS := reset jobs

.PHONY: gls gls-rtl

# the netlist follows the RTL through the synthesis flow's own target
$(GLS_NETLIST): $(shell cat $(RTL_LIST)) syn/config.mk syn/ppl_fft_top.sdc
	$(MAKE) --no-print-directory synth

$(GLS_VECTOR_BIN): $(GLS_VECTOR_SOURCES)
	@mkdir -p $(GLS_WORK)/vectors
	verilator --binary --top-module ppl_gls_vectors --Mdir $(GLS_WORK)/vectors --build-jobs $(JOBS) \
		-CFLAGS -O1 -o Vppl_gls_vectors $(GLS_VECTOR_SOURCES)

$(GLS_VECTORS): $(GLS_VECTOR_BIN)
	$(GLS_VECTOR_BIN) +OUT=$@ > $(GLS_WORK)/vectors.log
	@grep -q '^ppl_gls_vectors: .* jobs written' $(GLS_WORK)/vectors.log

# Icarus only warns on a port width mismatch, which here means the copied port structs are wrong.
$(GLS_SIM): $(GLS_NETLIST) $(GLS_TB) $(GLS_MACROS)
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(GLS_WORK)
	iverilog -g2012 -s ppl_gls_tb -o $@ $(GLS_TB) $(GLS_MACROS) $(GLS_CELLS) $(GLS_NETLIST) \
		> $(GLS_WORK)/iverilog.log 2>&1 || { cat $(GLS_WORK)/iverilog.log; rm -f $@; exit 1; }
	@! grep -E 'expects [0-9]+ bit' $(GLS_WORK)/iverilog.log || { rm -f $@; exit 1; }

# both runs at once, each loads the netlist on its own
gls: $(GLS_SIM) $(GLS_VECTORS)
	@rm -f $(GLS_WORK)/*.result
	@printf '%s\n' $(GLS_TESTS) | xargs -P 2 -n 1 sh -c ' \
		vvp -n $(GLS_SIM) +TEST=$$0 +VECTORS=$(GLS_VECTORS) > $(GLS_WORK)/$$0.log 2>&1; \
		result=$$(grep -E "^gls $$0: (PASS|FAIL)" $(GLS_WORK)/$$0.log | tail -n 1); \
		[ -n "$$result" ] || result="gls $$0: FAIL no result line, see $(GLS_WORK)/$$0.log"; \
		echo "$$result" | tee $(GLS_WORK)/$$0.result'
	@test $$(cat $(GLS_WORK)/*.result | grep -c ': PASS ') -eq $(words $(GLS_TESTS))

# same testbench on the RTL, outside CI
GLS_RTL_WORK := $(GLS_WORK)/rtl
GLS_RTL_BIN := $(GLS_RTL_WORK)/Vppl_gls_tb
GLS_RTL_BUILD_JOBS ?= 2
GLS_RTL_SEED ?= 1

# Verilator holds no X, so the testbench drops its demand for unknown outputs before reset and
# random initial values stand in for them. Width warnings stay fatal because they are the port
# struct mismatches.
$(GLS_RTL_BIN): $(RTL_LIST) $(shell cat $(RTL_LIST)) $(GLS_TB) $(GLS_MACROS)
	@mkdir -p $(GLS_RTL_WORK)
	verilator --binary --timing --assert -j $(GLS_RTL_BUILD_JOBS) --timescale 1ns/1ps \
		--x-assign unique --x-initial unique -DSYNTHESIS -DPPL_GLS_TWO_STATE \
		-f $(RTL_LIST) $(GLS_MACROS) $(GLS_TB) \
		--top-module ppl_gls_tb --Mdir $(GLS_RTL_WORK) -o Vppl_gls_tb

gls-rtl: $(GLS_RTL_BIN) $(GLS_VECTORS)
	@rm -f $(GLS_RTL_WORK)/*.result
	@for test in $(GLS_TESTS); do \
		$(GLS_RTL_BIN) +TEST=$$test +VECTORS=$(GLS_VECTORS) +verilator+rand+reset+2 \
			+verilator+seed+$(GLS_RTL_SEED) > $(GLS_RTL_WORK)/$$test.log 2>&1; \
		result=$$(grep -E "^gls $$test: (PASS|FAIL)" $(GLS_RTL_WORK)/$$test.log | tail -n 1); \
		[ -n "$$result" ] || result="gls $$test: FAIL no result line, see $(GLS_RTL_WORK)/$$test.log"; \
		echo "$$result (RTL)" | tee $(GLS_RTL_WORK)/$$test.result; \
	done
	@test $$(cat $(GLS_RTL_WORK)/*.result | grep -c ': PASS ') -eq $(words $(GLS_TESTS))
