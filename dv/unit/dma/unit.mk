DMA_OUT := $(BUILD)/dma

.PHONY: test-dma test-lib lint-dma
UNIT_TESTS += test-dma test-lib

test-dma:
	$(SIM) $(DMA_OUT)/sim dpk_dma_tb $(SEED) -f dv/unit/dma/files.f

test-lib:
	$(SIM) $(DMA_OUT)/lib dpk_lib_tb $(SEED) -f dv/unit/dma/lib_files.f

lint-dma:
	verilator --lint-only -Wall --timing --top-module dpk_dma_tb rtl/lint.vlt dv/unit/dma/lint.vlt \
		-f dv/unit/dma/files.f
	slang --quiet --top dpk_dma_tb -f dv/unit/dma/files.f
	verilator --lint-only -Wall --timing --top-module dpk_lib_tb rtl/lint.vlt dv/unit/dma/lint.vlt \
		-f dv/unit/dma/lib_files.f
	slang --quiet --top dpk_lib_tb -f dv/unit/dma/lib_files.f
