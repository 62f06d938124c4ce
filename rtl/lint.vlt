`verilator_config

// package constants serve every unit, and each unit uses a few of them
lint_off -rule UNUSEDPARAM -file "*/dpk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// the sequencer keeps the context and the descriptor flags for the key port and the
// encapsulation programs, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*/dpk_seq.sv" -match "*host_seq_ctx_i*"
lint_off -rule UNUSEDSIGNAL -file "*/dpk_seq.sv" -match "*desc_q*"

// the key port, the ciphertext ram readers and the decoder and compare units are not built yet,
// so their enables, starts, clears and the key handshake have no reader
lint_off -rule UNUSEDSIGNAL -file "*/dpk_top.sv" -match "*key_ready_i*"
lint_off -rule UNUSEDSIGNAL -file "*/dpk_top.sv" -match "*ct_rdata*"
// the dma takes its commands on its command port and the conversions have no start, so those
// start bits have no reader either
lint_off -rule UNUSEDSIGNAL -file "*/dpk_top.sv" -match "*seq_all_start*"
lint_off -rule UNUSEDSIGNAL -file "*/dpk_top.sv" -match "*seq_all_clear*"
lint_off -rule UNUSEDSIGNAL -file "*/dpk_route.sv" -match "*seq_all_en_i*"

// the scratch writer stores whole words and takes valid and last from share 0, because the two
// streams move in lockstep
lint_off -rule UNUSEDSIGNAL -file "*/dpk_route.sv" -match "*scratch_wr_strm*"

// the coefficient ram is two macro slices side by side with no select flop, so that mapping of the
// wrapper has nothing to reset
lint_off -rule UNUSEDSIGNAL -file "*/dpk_ram_1p.sv" -match "*rst_ni*"
