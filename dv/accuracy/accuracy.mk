ACCURACY_BUILD := $(BUILD)/accuracy
ACCURACY_SCRIPT := dv/accuracy/ppl_accuracy.py

TOP_TESTS += accuracy

.PHONY: accuracy accuracy-model

accuracy: build-top
	python3 $(ACCURACY_SCRIPT) --sim $(TOP_BIN) --plusarg +TEST=file --work $(ACCURACY_BUILD)/top \
		$(if $(COV_DATA),--plusarg +verilator+coverage+file+$(ACCURACY_BUILD)/coverage.dat)

accuracy-model: build-model
	python3 $(ACCURACY_SCRIPT) --sim $(MODEL_BIN) --work $(ACCURACY_BUILD)/model
