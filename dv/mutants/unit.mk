MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS ?= front dma addr datapath buffers compute
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 2400
MUTANT_IDS ?=
MUTANT_BUILD := $(BUILD)/mutants

.PHONY: mutants

mutants:
	dv/mutants/run.sh $(MUTANT_TABLE) $(MUTANT_BUILD) "$(MUTANT_UNITS)" $(MUTANT_JOBS) $(MUTANT_TIMEOUT) "$(MUTANT_IDS)"
