DMA_BUILD := $(BUILD)/dma
DMA_RTL := rtl/ppl_pkg.sv rtl/ppl_fifo.sv rtl/ppl_dma_split.sv rtl/ppl_dma_arbiter.sv \
	rtl/ppl_dma_read.sv rtl/ppl_dma_write.sv rtl/ppl_dma.sv
DMA_TB := dv/unit/dma/dma_tb_pkg.sv dv/unit/dma/dma_axi_mem.sv dv/unit/dma/dma_tb.sv

# the count line of each testbench and the items that must reach their plan
DMA_ITEMS := transfers closed,bursts compared,beats compared,responses compared
DMA_RATE_ITEMS := runs measured,gaps compared,beats counted,completions seen

.PHONY: test-dma
test-dma:
	@mkdir -p $(DMA_BUILD)
	verilator --binary --timing --assert --x-initial unique -Wno-fatal -O2 -j $(JOBS) $(COV_VFLAGS) --timescale 1ns/1ps -Idv/unit/dma \
		--top-module dma_tb -Mdir $(DMA_BUILD) -o dma_tb $(DMA_RTL) $(DMA_TB) > $(DMA_BUILD)/build.log 2>&1 \
		|| { cat $(DMA_BUILD)/build.log; exit 1; }
	$(DMA_BUILD)/dma_tb +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,dma) \
		> $(DMA_BUILD)/run.log 2>&1; status=$$?; cat $(DMA_BUILD)/run.log; \
		awk -v name=dma -v items='$(DMA_ITEMS)' -f dv/unit/result.awk $(DMA_BUILD)/run.log && \
		test $$status -eq 0

UNIT_TESTS += test-dma

# strided rates against a memory of fixed response time, no coverage taken
.PHONY: test-dma-rate
test-dma-rate:
	@mkdir -p $(DMA_BUILD)-rate
	verilator --binary --timing --assert --x-initial unique -Wno-fatal -O2 -j $(JOBS) --timescale 1ns/1ps -Idv/unit/dma \
		--top-module dma_rate_tb -Mdir $(DMA_BUILD)-rate -o dma_rate_tb $(DMA_RTL) dv/unit/dma/dma_tb_pkg.sv \
		dv/unit/dma/dma_rate_tb.sv \
		> $(DMA_BUILD)-rate/build.log 2>&1 || { cat $(DMA_BUILD)-rate/build.log; exit 1; }
	$(DMA_BUILD)-rate/dma_rate_tb +verilator+seed+1 +verilator+rand+reset+2 > $(DMA_BUILD)-rate/run.log 2>&1; \
		status=$$?; cat $(DMA_BUILD)-rate/run.log; \
		awk -v name='dma rate' -v items='$(DMA_RATE_ITEMS)' -f dv/unit/result.awk $(DMA_BUILD)-rate/run.log && \
		test $$status -eq 0

UNIT_TESTS += test-dma-rate
