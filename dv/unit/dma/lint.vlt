`verilator_config

// the behavioral memory and the testbench keep their queues and scoreboards in blocking code
lint_off -rule BLKSEQ -file "*dv/unit/dma/*"

// the testbench resets its drivers asynchronously and samples reset in its monitors
lint_off -rule SYNCASYNCNET -file "*dv/unit/dma/dpk_dma_tb.sv"

// the manager uses read and write IDs 0 and 1 only, and the order checker follows the data bits
// of the read streams, not their flags
lint_off -rule UNUSEDSIGNAL -file "*dv/chk/dpk_dma_order_chk.sv" -match "*m_axi_*id_*"
lint_off -rule UNUSEDSIGNAL -file "*dv/chk/dpk_dma_order_chk.sv" -match "*dma_rd_strm*"

// the burst tracking checker closes the unit checker's file, so that it merges apart from it
lint_off -rule DECLFILENAME -file "*dv/chk/dpk_dma_chk.sv" -match "*dpk_dma_flight_chk*"
