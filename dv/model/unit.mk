MODEL_BUILD := $(BUILD)/model
MODEL_BIN := $(MODEL_BUILD)/Vppl_model_tb
MODEL_SOURCES := dv/tb/ppl_ref_pkg.sv dv/model/ppl_model_tb.sv

UNIT_TESTS += test-model

.PHONY: build-model test-model

$(MODEL_BIN): $(MODEL_SOURCES) dv/model/unit.mk
	@mkdir -p $(MODEL_BUILD)
	verilator --binary --timing --assert -Wall -Wno-fatal --top-module ppl_model_tb \
	  --Mdir $(MODEL_BUILD)/obj --build-jobs $(JOBS) -CFLAGS -O1 -o ../Vppl_model_tb $(MODEL_SOURCES)

build-model: $(MODEL_BIN)

test-model: build-model
	$(MODEL_BIN) +verilator+quiet | tee $(MODEL_BUILD)/test.log
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(MODEL_BUILD)/test.log | tail -n 1 | grep -q ' 0 failed$$'
