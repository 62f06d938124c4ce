`verilator_config

// package constants serve every unit, and each unit uses a few of them
lint_off -rule UNUSEDPARAM -file "*/dpk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// the compare unit takes the job's context from the host, so the sequencer's copy has no reader
lint_off -rule UNUSEDSIGNAL -file "*/dpk_seq.sv" -match "*host_seq_ctx_i*"
// the sequencer reads the opcode, key flags and buffer addresses of its descriptor copy. Lanes and
// hiding arrive with the parameter snapshot, and the host fetches the parameter block and writes the
// tag into the record from its own copy.
lint_off -rule UNUSEDSIGNAL -file "*/dpk_seq.sv" -match "*desc_q*"

// the dma takes its commands on its command port and the conversions have no start, so those
// start bits have no reader
lint_off -rule UNUSEDSIGNAL -file "*/dpk_top.sv" -match "*seq_all_start*"
// the router switches ram ports for the dma, sampler, multiplier and reed-muller units only, so
// the other units' enables have no reader there
lint_off -rule UNUSEDSIGNAL -file "*/dpk_route.sv" -match "*seq_all_en_i*"

// the scratch writer stores whole words and takes valid and last from share 0, because the two
// streams move in lockstep
lint_off -rule UNUSEDSIGNAL -file "*/dpk_route.sv" -match "*scratch_wr_strm*"

// the coefficient ram is two macro slices side by side with no select flop, so that mapping of the
// wrapper has nothing to reset
lint_off -rule UNUSEDSIGNAL -file "*/dpk_ram_1p.sv" -match "*rst_ni*"
