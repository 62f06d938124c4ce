`verilator_config

// the behavioral memory and the testbench keep their queues and scoreboards in blocking code
lint_off -rule BLKSEQ -file "*dv/unit/dma/*"

// the testbench resets its drivers asynchronously and samples reset in its monitors
lint_off -rule SYNCASYNCNET -file "*dv/unit/dma/dpk_dma_tb.sv"
