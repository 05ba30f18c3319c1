# DMA unit testbench targets

DMA_TB_F := dv/dma/pnp_dma_tb.f
DMA_BUILD := $(BUILD)/dma
DMA_VL_TESTS := load linear store spad mixed stress fullbuf errors reset abort drop bandwidth \
	short short_errors drop_at_issue burst_limit far

.PHONY: dma-test dma-bw dma-verilate

# Every DMA unit test
dma-test:
	SIM_CMD='$(SIM_CMD)' $(PYTHON) dv/run_tests.py --lists dv/dma/tests.list --out $(DMA_BUILD)/test

# Read bandwidth on a 1 MiB box at 200-cycle read latency (fails under 90%),
# and on a box of 7-pixel rows at 150- and 200-cycle latency
dma-bw:
	SIM_CMD='$(SIM_CMD)' $(PYTHON) dv/run_tests.py --lists dv/dma/tests.list --filter _bw --jobs 3 --out $(DMA_BUILD)/bw
	@grep -h "DMA read bandwidth" $(DMA_BUILD)/bw/dma_bw.s1.log
	@grep -h "DMA short-row read" $(DMA_BUILD)/bw/dma_short_bw150.s1.log $(DMA_BUILD)/bw/dma_short_bw200.s1.log

# The same testbench built and run under Verilator, one seed a test
dma-verilate:
	@mkdir -p $(DMA_BUILD)/vl
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module pnp_dma_tb \
		-f $(DMA_TB_F) -Mdir $(DMA_BUILD)/vl -o pnp_dma_tb -j 0
	@for t in $(DMA_VL_TESTS); do \
		echo "dma-verilate: $$t"; \
		$(DMA_BUILD)/vl/pnp_dma_tb +test=$$t +batches=4 > $(DMA_BUILD)/vl/$$t.log 2>&1; \
		grep -q "TEST PASSED" $(DMA_BUILD)/vl/$$t.log && \
		! grep -qE "TEST FAILED|Error|error:|Assertion failed|ASSERT|\\\$$fatal" $(DMA_BUILD)/vl/$$t.log || \
		{ echo "dma-verilate: $$t failed, see $(DMA_BUILD)/vl/$$t.log"; exit 1; }; \
	done
