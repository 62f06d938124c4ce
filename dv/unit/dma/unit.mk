DMA_OUT := $(BUILD)/dma

.PHONY: test-dma lint-dma
UNIT_TESTS += test-dma

test-dma:
	$(SIM) $(DMA_OUT)/sim dpk_dma_tb $(SEED) -f dv/unit/dma/files.f

lint-dma:
	verilator --lint-only -Wall --timing --top-module dpk_dma_tb rtl/lint.vlt dv/unit/dma/lint.vlt \
		-f dv/unit/dma/files.f
	slang --quiet --top dpk_dma_tb -f dv/unit/dma/files.f
