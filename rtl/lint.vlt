`verilator_config

// package constants serve every unit, and each unit uses a few of them
lint_off -rule UNUSEDPARAM -file "*/dpk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// the sequencer keeps the context and the descriptor flags for the key port and the
// encapsulation programs, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*/dpk_seq.sv" -match "*host_seq_ctx_i*"
lint_off -rule UNUSEDSIGNAL -file "*/dpk_seq.sv" -match "*desc_q*"
