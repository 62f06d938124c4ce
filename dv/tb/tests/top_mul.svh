  // buffers of the multiplier tests, large enough for the largest parameter set
  localparam longint unsigned MulOffEk = 64'h8000;
  localparam longint unsigned MulOffDk0 = 64'hC000;
  localparam longint unsigned MulOffDk1 = 64'hC100;
  localparam longint unsigned MulOffKey0 = 64'hC180;
  localparam longint unsigned MulOffKey1 = 64'hC1C0;
  localparam longint unsigned MulOffCt = 64'hC200;
  localparam int unsigned MulCtx = 9;
  localparam int unsigned MulHidingChunkCycles = 5;
  localparam real MulLatencyTolerance = 0.02;

  // one multiplier run, from the cycle in which the sequencer starts it (its bits of seq_all_start
  // and seq_all_unit_en) to the cycle of its done (all_seq_done) or of a clear; the latency is the
  // difference, which is how the multiplier's own testbench counts from start to done
  typedef struct {
    longint unsigned start;
    longint unsigned stop;
    bit done;
    longint unsigned enabled;
    longint unsigned field_idle;
    longint unsigned draws;
    longint unsigned port_bits;
    int unsigned port_peak;
    longint unsigned taken_bits;
    int unsigned taken_peak;
    longint unsigned other_draws;
    int unsigned boundaries;
    longint unsigned last_boundary;
    int unsigned chunk_min;
    int unsigned chunk_max;
    int unsigned entropy_words;
    int unsigned reseeds;
    int unsigned reseeds_unaligned;
    int unsigned reseeds_chunk;
    longint unsigned steps_before;
    int unsigned words_before;
    longint unsigned steps_at_reseed;
    longint unsigned dense_reads;
    longint unsigned dense_jumps;
    int unsigned last_dense;
    longint unsigned taps[MaxLanes];
    longint unsigned stages[MaxLanes];
    longint unsigned conversions;
  } mul_run_t;

  mul_run_t mul_runs[$];
  mul_run_t mul_now;
  bit mul_active = 1'b0;
  bit mul_boundary_seen = 1'b0;
  bit mul_chunk_seen = 1'b0;
  bit mul_reseeding = 1'b0;
  // entropy words since the last draw of any unit, so that a reseed that opens at the step boundary
  // a cycle before the multiplier starts is counted whole
  int unsigned mul_pre_words = 0;
  // PRNG steps since the last reseed opened, and the count at which it opened
  longint unsigned mul_steps = 0;
  longint unsigned mul_steps_open = 0;
  bit mul_words_open = 1'b0;

  // sampled on the clock edge, so every figure belongs to the cycle that ends there
  always @(posedge clk) begin
    if (!rst_n) begin
      mul_active = 1'b0;
    end else begin
      logic enabled;
      logic handshake;
      logic entropy_word;
      int unsigned taken;
      enabled = dut.seq_all_unit_en[UnitMul];
      handshake = dut.mul_prng_draw && dut.prng_mul_valid;
      entropy_word = entropy_valid && entropy_ready;

      // a step start is a boundary too, so a reseed may open the run. Whole reseeds ahead of the
      // start were taken before the multiplier ran and stay out of the run.
      if (!mul_active && enabled && dut.seq_all_start[UnitMul]) begin
        mul_now = '{default: 0};
        mul_now.start = cycle;
        mul_now.steps_before = mul_steps;
        mul_now.words_before = mul_pre_words - mul_pre_words % PrngSeedWords;
        if (mul_now.words_before != 0) mul_now.steps_at_reseed = mul_steps_open;
        mul_active = 1'b1;
        mul_boundary_seen = 1'b1;
        mul_chunk_seen = 1'b0;
        mul_reseeding = 1'b0;
        if (mul_pre_words % PrngSeedWords != 0) begin
          mul_now.entropy_words = mul_pre_words % PrngSeedWords;
          mul_now.reseeds = 1;
          mul_reseeding = 1'b1;
        end
      end
      if (handshake || (dut.keccak_prng_draw && dut.prng_keccak_valid)
          || (dut.samp_prng_draw && dut.prng_samp_valid) || dut.u_prng.step_draw)
        mul_pre_words = 0;
      else if (entropy_word) mul_pre_words++;

      // steps counted as RESEED_LIMIT counts them, restarted by each run of entropy words
      if (entropy_word && !mul_words_open) begin
        mul_steps_open = mul_steps;
        mul_steps = 0;
      end
      if (entropy_word) mul_words_open = 1'b1;
      if (dut.u_prng.step_draw) begin
        mul_words_open = 1'b0;
        mul_steps++;
      end

      if (mul_active) begin
        if (enabled) mul_now.enabled++;
        if (enabled && !dut.prng_mul_valid) mul_now.field_idle++;

        // bits drawn are the width of the multiplier's field on each draw handshake, bits taken
        // are the mask and auxiliary bits that the randomness checker sees the datapath use
        if (handshake) begin
          mul_now.draws++;
          mul_now.port_bits += $bits(dut.prng_mul_rand);
          if ($bits(dut.prng_mul_rand) > mul_now.port_peak)
            mul_now.port_peak = $bits(dut.prng_mul_rand);
        end
        if (dut.mul_prng_draw) begin
          taken = dut.u_mul.u_rand_chk.mask_bits + dut.u_mul.u_rand_chk.aux_bits;
          mul_now.taken_bits += taken;
          if (taken > mul_now.taken_peak) mul_now.taken_peak = taken;
        end
        if ((dut.keccak_prng_draw && dut.prng_keccak_valid)
            || (dut.samp_prng_draw && dut.prng_samp_valid))
          mul_now.other_draws++;

        // a reseed is the run of entropy words between two draws, opened at a boundary
        if (dut.mul_prng_boundary) begin
          if (mul_now.boundaries != 0) begin
            if (mul_now.chunk_min == 0 || cycle - mul_now.last_boundary < mul_now.chunk_min)
              mul_now.chunk_min = cycle - mul_now.last_boundary;
            if (cycle - mul_now.last_boundary > mul_now.chunk_max)
              mul_now.chunk_max = cycle - mul_now.last_boundary;
          end
          mul_now.last_boundary = cycle;
          mul_now.boundaries++;
          mul_boundary_seen = 1'b1;
          mul_chunk_seen = 1'b1;
        end
        if (entropy_word) begin
          mul_now.entropy_words++;
          if (!mul_reseeding) begin
            mul_now.reseeds++;
            if (!mul_boundary_seen) mul_now.reseeds_unaligned++;
            if (mul_chunk_seen) mul_now.reseeds_chunk++;
          end
          mul_reseeding = 1'b1;
        end
        if (handshake) begin
          mul_boundary_seen = 1'b0;
          mul_chunk_seen = 1'b0;
          mul_reseeding = 1'b0;
        end

        // lane 0 reads of the dense vector that do not follow the word before
        if (dut.mul_dense_req[0].cs && !dut.mul_dense_req[0].we) begin
          if (mul_now.dense_reads != 0 && int'(dut.mul_dense_req[0].addr) != mul_now.last_dense + 1)
            mul_now.dense_jumps++;
          mul_now.last_dense = dut.mul_dense_req[0].addr;
          mul_now.dense_reads++;
        end

        // antecedents of the bound P2, P4 and P5 checkers
        for (int r = 0; r < MaxLanes; r++)
          if (dut.u_mul.u_p4_chk.ctrl_advance && dut.u_mul.u_p4_chk.ctrl_lane[r]) mul_now.taps[r]++;
        if (dut.u_mul.g_lane[0].u_branch.u_p5_chk.update) mul_now.stages[0]++;
        if (dut.u_mul.g_lane[1].u_branch.u_p5_chk.update) mul_now.stages[1]++;
        if (dut.u_mul.g_lane[2].u_branch.u_p5_chk.update) mul_now.stages[2]++;
        if (dut.u_mul.g_lane[3].u_branch.u_p5_chk.update) mul_now.stages[3]++;
        if (dut.u_conv.u_submodn.u_p2_chk.result_valid_q && dut.u_conv.u_submodn.u_p2_chk.en_i)
          mul_now.conversions++;

        if (dut.all_seq_done[UnitMul] || (enabled && dut.seq_all_clear[UnitMul])) begin
          mul_now.stop = cycle;
          mul_now.done = dut.all_seq_done[UnitMul];
          mul_runs.push_back(mul_now);
          mul_active = 1'b0;
        end
      end
    end
  end

  // parameter sets from the case files, each checked for the values it must hold
  dpk_tb_param_t mul_param[string];
  dpk_tb_block_t mul_block[string];

  task automatic mul_load(input string set, input int unsigned n, input int unsigned omega,
                          input int unsigned omega_r);
    dpk_tb_param_t p;
    dpk_tb_block_t block;
    load_param({set, ".hex"}, p, block);
    if (p.n != n || p.omega != omega || p.omega_r != omega_r || p.n_mu != (1 << 24) / n
        || p.threshold != p.n_mu * n || p.layout != default_layout(n, p.l))
      fail({set, ".hex does not hold the expected parameter set"});
    mul_param[set] = p;
    mul_block[set] = block;
  endtask

  task automatic mul_load_all();
    mul_load("kg_param_hqc1", 17669, 66, 75);
    mul_load("kg_param_hqc1w", 17669, 67, 76);
    mul_load("kg_param_hqc3", 35851, 100, 114);
    mul_load("kg_param_hqc3w", 35851, 101, 115);
    mul_load("kg_param_hqc5", 57637, 131, 149);
    mul_load("kg_param_hqc5w", 57637, 132, 150);
  endtask

  function automatic int unsigned mul_chunks(input int unsigned omega, input int unsigned lanes);
    return (omega + lanes - 1) / lanes;
  endfunction

  function automatic int unsigned mul_target(input int unsigned n, input int unsigned omega,
                                             input int unsigned lanes);
    return mul_chunks(omega, lanes) * (words_of(n) + 11) + 4 * lanes + 40;
  endfunction

  // a job and what the multiplier did in it
  typedef struct {
    string set;
    dpk_tb_block_t block;
    int unsigned opcode;
    int unsigned n;
    int unsigned omega;
    int unsigned omega_r;
    int unsigned lanes;
    bit hiding;
    longint unsigned seed;
    dpk_tb_desc_t desc;
    int unsigned slot;
    int unsigned entropy_mark;
    int unsigned run_mark;
    int unsigned bus_mark;
    int unsigned status;
    int unsigned cycles;
    int unsigned latency;
    int unsigned runs;
    mul_run_t run;
  } mul_job_t;

  // memory words that the job in flight reads, as they were at its post
  longint unsigned mul_image_addr[$];
  logic [63:0] mul_image_data[$];
  longint unsigned mul_image_lo[$];
  longint unsigned mul_image_hi[$];

  int unsigned mul_job_count = 0;
  // place the parameter block and the descriptor with a restarted entropy sequence, then ring
  task automatic mul_post(input string set, input dpk_tb_block_t block,
                          input int unsigned lanes_log2, input bit hiding,
                          input longint unsigned seed, output mul_job_t job);
    longint unsigned base;
    base = region(MulCtx);
    job = '{set: "", default: 0};
    job.set = set;
    job.block = block;
    job.opcode = OpKeygen;
    job.n = block[0][15:0];
    job.omega = block[0][23:16];
    job.omega_r = block[0][31:24];
    job.lanes = 1 << lanes_log2;
    job.hiding = hiding;
    job.seed = seed;

    job.desc = job_desc(MulCtx, OpKeygen, 32'h3000_0000 + mul_job_count, 0);
    job.desc.flags = desc_flags(lanes_log2, hiding, 1'b0, 1'b0);
    job.desc.addr[1] = base + MulOffEk;
    job.desc.addr[2] = base + MulOffDk0;
    job.desc.addr[3] = base + MulOffDk1;
    mul_job_count++;
    u_mem.store.write_block(job.desc.addr[0], block);
    u_mem.store.forget(job.desc.addr[1], MulOffDk0 - MulOffEk);
    u_mem.store.forget(job.desc.addr[2], DkBytes);
    u_mem.store.forget(job.desc.addr[3], DkBytes);
    mul_image_clear();
    mul_ring(job);
  endtask

  task automatic mul_ring(inout mul_job_t job);
    u_entropy.cfg.seed = job.seed;
    u_entropy.cfg.restart = 1'b1;
    wait_cycles(3);
    job.entropy_mark = u_entropy.cfg.taken.size();
    job.run_mark = mul_runs.size();
    job.bus_mark = bus_mark();
    post(MulCtx, desc_block(job.desc), job.slot);
  endtask

  function automatic void mul_image_clear();
    mul_image_addr.delete();
    mul_image_data.delete();
    mul_image_lo.delete();
    mul_image_hi.delete();
  endfunction

  function automatic void mul_image(input longint unsigned addr, input int unsigned bytes);
    mul_image_lo.push_back(addr);
    mul_image_hi.push_back(addr + span_of(bytes));
    for (int unsigned w = 0; w < span_of(bytes) / 8; w++) begin
      mul_image_addr.push_back(addr + 8 * w);
      mul_image_data.push_back(u_mem.store.read64(addr + 8 * w));
    end
  endfunction

  // encapsulation on the keys of the last key generation, K to memory
  task automatic mul_encaps_post(input mul_job_t keys, input int unsigned lanes_log2,
                                 input bit hiding, input longint unsigned seed,
                                 output mul_job_t job);
    longint unsigned base;
    int unsigned ct_len;
    base = region(MulCtx);
    job = '{set: "", default: 0};
    job.set = keys.set;
    job.block = keys.block;
    job.opcode = OpEncaps;
    job.n = keys.n;
    job.omega = keys.omega;
    job.omega_r = keys.omega_r;
    job.lanes = 1 << lanes_log2;
    job.hiding = hiding;
    job.seed = seed;
    ct_len = job.block[15][63:48];
    if (MulOffCt + span_of(ct_len) > RegionBytes)
      fail($sformatf("%s: a ciphertext of %0d bytes does not fit the region", job.set, ct_len));

    job.desc = job_desc(MulCtx, OpEncaps, 32'h3000_0000 + mul_job_count, 0);
    job.desc.flags = desc_flags(lanes_log2, hiding, 1'b1, 1'b0);
    job.desc.addr[1] = base + MulOffEk;
    job.desc.addr[4] = base + MulOffCt;
    job.desc.addr[5] = base + MulOffKey0;
    job.desc.addr[6] = base + MulOffKey1;
    mul_job_count++;
    u_mem.store.write_block(job.desc.addr[0], job.block);
    mul_image_clear();
    mul_image(job.desc.addr[1], job.block[13][47:32]);
    u_mem.store.forget(job.desc.addr[4], span_of(ct_len));
    u_mem.store.forget(job.desc.addr[5], KeyBytes);
    u_mem.store.forget(job.desc.addr[6], KeyBytes);
    mul_ring(job);
  endtask

  function automatic string mul_op_name(input int unsigned opcode);
    return opcode == OpKeygen ? "keygen" : "encaps";
  endfunction

  // multiplications of a job and the sparse weight of each, y in key generation and r2 in both
  // products of an encapsulation
  function automatic int unsigned mul_sweeps(input int unsigned opcode);
    return opcode == OpKeygen ? 1 : 2;
  endfunction

  function automatic int unsigned mul_weight(input mul_job_t job);
    return job.opcode == OpKeygen ? job.omega : job.omega_r;
  endfunction

  // wait for the record, then check the outputs against the model and dump them
  task automatic mul_finish(inout mul_job_t job, input int unsigned status,
                            input int unsigned budget = 400000);
    dpk_tb_cpl_t cpl;
    sb_job_t check;
    int unsigned ended;
    wait_cpl(MulCtx, cpl, budget);
    check = sb_model_job(MulCtx, desc_block(job.desc), job.block, job.slot, status,
                         $sformatf("%s %s at %0d lanes, hiding %0d", job.set,
                                   mul_op_name(job.opcode), job.lanes, job.hiding));
    foreach (mul_image_addr[i]) begin
      check.image_addr.push_back(mul_image_addr[i]);
      check.image_data.push_back(mul_image_data[i]);
    end
    sb_entropy_taken(check, job.entropy_mark, u_entropy.cfg.taken.size());
    // the dump is recomputed as key generations only
    if (job.opcode == OpKeygen)
      check.dump_label = $sformatf("%s lanes %0d hiding %0d seed %016h", job.set, job.lanes,
                                   job.hiding, job.seed);
    sb_check(check, cpl);
    job.status = cpl.status;
    job.cycles = cpl.cycles;
    job.runs = mul_runs.size() - job.run_mark;
    if (job.runs != 0) job.run = mul_runs[job.run_mark];
    if (job.runs != 0 && job.run.done) job.latency = job.run.stop - job.run.start;
    if (cpl.status != StOk || status != StOk) return;

    ended = 0;
    for (int unsigned i = job.run_mark; i < mul_runs.size(); i++) if (mul_runs[i].done) ended++;
    if (job.runs != mul_sweeps(job.opcode) || ended != job.runs)
      fail($sformatf("%s %s: %0d multiplier runs in the job, %0d ended with done, expected %0d",
                     job.set, mul_op_name(job.opcode), job.runs, ended, mul_sweeps(job.opcode)));

    // bursts only to the job's own buffers, its ring slots and its parameter block
    for (int unsigned i = job.bus_mark; i < bus_mark(); i++) begin
      dpk_tb_bus_rec_t b;
      longint unsigned hi;
      bit allowed;
      b = u_mem.store.bursts[i];
      hi = b.addr + 8 * b.beats;
      if (job.opcode == OpKeygen && b.write)
        allowed = (b.addr >= job.desc.addr[1] && hi <= job.desc.addr[1] + span_of(ek_bytes(job.n)))
            || (b.addr >= job.desc.addr[2] && hi <= job.desc.addr[2] + DkBytes && b.id == 0)
            || (b.addr >= job.desc.addr[3] && hi <= job.desc.addr[3] + DkBytes && b.id == 1);
      else if (b.write)
        allowed = (b.addr >= job.desc.addr[4]
                   && hi <= job.desc.addr[4] + span_of(job.block[15][63:48]))
            || (b.addr >= job.desc.addr[5] && hi <= job.desc.addr[5] + KeyBytes && b.id == 0)
            || (b.addr >= job.desc.addr[6] && hi <= job.desc.addr[6] + KeyBytes && b.id == 1);
      else
        allowed = (b.addr >= job.desc.addr[0] && hi <= job.desc.addr[0] + 128)
            || (b.addr >= fw_desc_base[MulCtx] && hi <= fw_desc_base[MulCtx] + 128 * 16)
            || mul_image_covers(b.addr, hi);
      if (b.write)
        allowed |= b.addr >= fw_cpl_base[MulCtx] && hi <= fw_cpl_base[MulCtx] + 16 * 16
            && b.id == 0;
      if (!allowed)
        fail($sformatf("%s: %s burst of %0d beats at 0x%08h with ID %0d", job.set,
                       b.write ? "write" : "read", b.beats, b.addr, b.id));
    end
  endtask

  function automatic bit mul_image_covers(input longint unsigned lo, input longint unsigned hi);
    foreach (mul_image_lo[i]) if (lo >= mul_image_lo[i] && hi <= mul_image_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic mul_job(input string set, input int unsigned lanes_log2, input bit hiding,
                         input longint unsigned seed, input int unsigned status,
                         output mul_job_t job);
    mul_post(set, mul_block[set], lanes_log2, hiding, seed, job);
    mul_finish(job, status);
  endtask

  function automatic void mul_print(input mul_job_t job);
    string head;
    head = $sformatf("mul: %s lanes %0d hiding %0d", job.set, job.lanes, job.hiding);
    $display("%s seed %016h status %s: latency %0d, %0d cycles enabled, %0d draws", head,
             job.seed, status_name(job.status), job.latency, job.run.enabled, job.run.draws);
    $display("%s: %0d cycles without random bits, %0d reseeds of %0d words, %0d boundaries", head,
             job.run.field_idle, job.run.reseeds, job.run.entropy_words, job.run.boundaries);
    $display("%s: %0d to %0d cycles between boundaries, m = %0d, %0d of %0d dense reads %s", head,
             job.run.chunk_min, job.run.chunk_max, words_of(job.n), job.run.dense_jumps,
             job.run.dense_reads, "out of order");
    $display("%s: in one cycle %0d bits drawn and %0d taken, %0.2f taken per enabled cycle", head,
             job.run.port_peak, job.run.taken_peak,
             job.run.enabled == 0 ? 0.0 : real'(job.run.taken_bits) / real'(job.run.enabled));
    $display("%s: P4 taps %0d %0d %0d %0d, P5 stages %0d %0d %0d %0d, P2 conversions %0d", head,
             job.run.taps[0], job.run.taps[1], job.run.taps[2], job.run.taps[3],
             job.run.stages[0], job.run.stages[1], job.run.stages[2], job.run.stages[3],
             job.run.conversions);
  endfunction

  // randomness, reseeds and checker activity of one of the job's sweeps
  function automatic void mul_check_run(input mul_job_t job, input int unsigned index = 0);
    string what;
    mul_run_t run;
    int unsigned weight;
    if (index >= job.runs) return;
    run = mul_runs[job.run_mark+index];
    weight = mul_weight(job);
    what = $sformatf("%s %s sweep %0d at %0d lanes, hiding %0d", job.set, mul_op_name(job.opcode),
                     index, job.lanes, job.hiding);
    if (run.port_peak > RandMulW || run.taken_peak > RandMulW)
      fail($sformatf("%s: %0d bits drawn and %0d taken in one cycle, at most %0d", what,
                     run.port_peak, run.taken_peak, RandMulW));
    if (run.draws == 0 || run.taken_bits == 0)
      fail($sformatf("%s: no random bits drawn", what));
    if (run.other_draws != 0)
      fail($sformatf("%s: %0d draws of other units' fields in the run", what,
                     run.other_draws));
    if (run.reseeds_unaligned != 0)
      fail($sformatf("%s: %0d reseeds started between chunk boundaries", what,
                     run.reseeds_unaligned));
    if (run.entropy_words != PrngSeedWords * run.reseeds)
      fail($sformatf("%s: %0d entropy words in %0d reseeds", what, run.entropy_words,
                     run.reseeds));
    for (int r = 0; r < MaxLanes; r++) begin
      if (r < job.lanes && (run.taps[r] == 0 || run.stages[r] == 0))
        fail($sformatf("%s: lane %0d met the P4 and P5 checkers %0d and %0d times", what, r,
                       run.taps[r], run.stages[r]));
      if (r >= job.lanes && (run.taps[r] != 0 || run.stages[r] != 0))
        fail($sformatf("%s: idle lane %0d advanced %0d times", what, r, run.taps[r]));
    end
    if (run.conversions == 0) fail($sformatf("%s: the P2 checker saw no conversion", what));

    // lane 0 reads each dense word once per chunk, in order only without hiding
    if (run.dense_reads != mul_chunks(weight, job.lanes) * words_of(job.n))
      fail($sformatf("%s: %0d dense reads on lane 0, %0d chunks of %0d words", what,
                     run.dense_reads, mul_chunks(weight, job.lanes), words_of(job.n)));
    if (!job.hiding && run.dense_jumps > 2 * mul_chunks(weight, job.lanes))
      fail($sformatf("%s: %0d dense reads out of order without hiding", what,
                     run.dense_jumps));
    if (job.hiding && run.dense_jumps < run.dense_reads / 4)
      fail($sformatf("%s: only %0d of %0d dense reads out of order with hiding", what,
                     run.dense_jumps, run.dense_reads));
  endfunction

  task automatic mul_setup(input int unsigned budget);
    cycle_budget = budget;
    mul_load_all();
    ctx_open(MulCtx, 16, 16);
    reg_poll(RegStatus, 32'h8, 32'h0, 50000, "zeroization after reset");
  endtask

  // bits per cycle and the bound checkers at 1, 2 and 4 lanes under backpressure
  task automatic test_mul_lanes(input bit hiding);
    mul_job_t job;
    mul_setup(400000);
    u_mem.cfg.backpressure(80);
    u_entropy.cfg.valid_pct = 90;
    for (int unsigned lanes_log2 = 0; lanes_log2 < 3; lanes_log2++) begin
      mul_job("kg_param_hqc1", lanes_log2, hiding, {$urandom, $urandom}, StOk, job);
      mul_print(job);
      if (job.status == StOk) mul_check_run(job);
    end
  endtask

  // start to done of the multiplier at four lanes, at the reset value of RESEED_LIMIT or with no
  // reseed within a job, averaged over several entropy seeds, with an entropy source that never
  // stalls and zero-wait memory
  task automatic test_mul_latency(input bit at_reset);
    string pairs[3] = '{"kg_param_hqc1", "kg_param_hqc3", "kg_param_hqc5"};
    int unsigned seeds;
    logic [31:0] reseed_limit;
    mul_job_t job;
    if (!$value$plusargs("seeds=%d", seeds)) seeds = 3;
    mul_setup(100000 + 3 * seeds * 120000);
    u_mem.cfg.zero_wait();
    u_entropy.cfg.valid_pct = 100;
    if (at_reset) begin
      reg_read(RegReseedLimit, reseed_limit);
      if (reseed_limit != ResetReseedLimit)
        fail($sformatf("RESEED_LIMIT reads %0d after reset, expected %0d", reseed_limit,
                       ResetReseedLimit));
    end else begin
      reseed_limit = 0;
      reg_write(RegReseedLimit, reseed_limit);
    end
    foreach (pairs[i]) begin
      dpk_tb_param_t p;
      real sum;
      real average;
      int unsigned target;
      p = mul_param[pairs[i]];
      sum = 0.0;
      for (int unsigned s = 0; s < seeds; s++) begin
        mul_job(pairs[i], 2, 1'b0, {$urandom, $urandom}, StOk, job);
        mul_print(job);
        if (job.status == StOk) mul_check_run(job);
        $display("LATENCY n %0d omega %0d seed %016h: %0d cycles, %0d reseeds in the sweep",
                 p.n, p.omega, job.seed, job.latency, job.run.reseeds);
        sum += real'(job.latency);
      end
      average = sum / real'(seeds);
      target = mul_target(p.n, p.omega, 4);
      $display("LATENCY n %0d omega %0d lanes 4 hiding 0 reseed limit %0d: %0.1f cycles %s",
               p.n, p.omega, reseed_limit, average,
               $sformatf("over %0d seeds, target %0d, deviation %0.2f%%", seeds, target,
                         100.0 * (average - target) / target));
      if (average > target * (1.0 + MulLatencyTolerance)
          || average < target * (1.0 - MulLatencyTolerance))
        fail($sformatf("multiplier latency at n %0d omega %0d is %0.1f cycles, target %0d",
                       p.n, p.omega, average, target));
    end
    if (!at_reset) reg_write(RegReseedLimit, ResetReseedLimit);
  endtask

  // cycles from one chunk boundary to the next, m + 12 without hiding and m + 16 with it, more
  // only while waiting for select bits, and never over five cycles more than without hiding
  function automatic void mul_check_chunks(input mul_job_t job);
    int unsigned m;
    m = words_of(job.n);
    if (job.run.boundaries < 2) fail($sformatf("%s: %0d chunk boundaries", job.set,
                                               job.run.boundaries));
    else if (!job.hiding && (job.run.chunk_min != m + 12 || job.run.chunk_max != m + 12))
      fail($sformatf("%s: chunks of %0d to %0d cycles without hiding, m + 12 = %0d", job.set,
                     job.run.chunk_min, job.run.chunk_max, m + 12));
    else if (job.hiding && (job.run.chunk_min < m + 16
                            || job.run.chunk_max > m + 12 + MulHidingChunkCycles))
      fail($sformatf("%s: chunks of %0d to %0d cycles with hiding, m + 16 = %0d", job.set,
                     job.run.chunk_min, job.run.chunk_max, m + 16));
  endfunction

  // key generation with hiding at four lanes at the parameter sets, and the cycles hiding adds to
  // the same job without it; no reseed within a job, so that reseeds do not blur the difference
  task automatic test_mul_sweep(input bit raised_hqc5);
    string sets[$];
    int unsigned seeds;
    mul_job_t job;
    if (!$value$plusargs("seeds=%d", seeds)) seeds = 3;
    if (raised_hqc5) sets = '{"kg_param_hqc5w"};
    else sets = '{"kg_param_hqc1", "kg_param_hqc1w", "kg_param_hqc3", "kg_param_hqc3w",
                  "kg_param_hqc5"};
    mul_setup(100000 + sets.size() * (seeds + 1) * 120000);
    u_mem.cfg.zero_wait();
    u_entropy.cfg.valid_pct = 100;
    reg_write(RegReseedLimit, 32'd0);
    foreach (sets[i]) begin
      dpk_tb_param_t p;
      int unsigned plain;
      int unsigned chunks;
      int unsigned worst;
      int unsigned counted;
      real sum;
      p = mul_param[sets[i]];
      chunks = mul_chunks(p.omega, 4);
      mul_job(sets[i], 2, 1'b0, {$urandom, $urandom}, StOk, job);
      mul_print(job);
      plain = job.latency;
      mul_check_chunks(job);
      sum = 0.0;
      worst = 0;
      counted = 0;
      for (int unsigned s = 0; s < seeds; s++) begin
        mul_job(sets[i], 2, 1'b1, {$urandom, $urandom}, StOk, job);
        mul_print(job);
        if (job.status != StOk) continue;
        mul_check_run(job);
        mul_check_chunks(job);
        sum += real'(job.latency);
        counted++;
        if (job.latency > plain + worst) worst = job.latency - plain;
        if (job.latency > plain + MulHidingChunkCycles * chunks)
          fail($sformatf("%s: hiding takes %0d cycles, %0d without, over %0d per chunk for %0d %s",
                         sets[i], job.latency, plain, MulHidingChunkCycles, chunks, "chunks"));
      end
      if (counted == 0) continue;
      $display("LATENCY n %0d omega %0d lanes 4 hiding 1: %0.1f cycles over %0d seeds, %s",
               p.n, p.omega, sum / real'(counted), counted,
               $sformatf("%0d without, at most %0.2f more per chunk, target %0d", plain,
                         real'(worst) / chunks, mul_target(p.n, p.omega, 4)));
    end
    reg_write(RegReseedLimit, ResetReseedLimit);
  endtask

  // upper bound on a multiplication's PRNG steps, which the sequencer compares with the steps left
  // before RESEED_LIMIT
  function automatic int unsigned mul_bound(input int unsigned n, input int unsigned weight,
                                            input int unsigned lanes, input bit hiding);
    return mul_chunks(weight, lanes) * (words_of(n) + 16 + 5 * hiding) + 4 * lanes + 40;
  endfunction

  // reseeds around each sweep of a job at the given limit: none inside, and one just ahead of the
  // start exactly when fewer steps than the bound are left
  function automatic void mul_check_reseeds(input mul_job_t job, input int unsigned limit,
                                            inout int unsigned early, inout int unsigned in_sweeps);
    int unsigned job_inside;
    int unsigned job_ahead;
    job_inside = 0;
    job_ahead = 0;
    for (int unsigned index = 0; index < job.runs; index++) begin
      mul_run_t run;
      int unsigned bound;
      string what;
      run = mul_runs[job.run_mark+index];
      bound = mul_bound(job.n, mul_weight(job), job.lanes, job.hiding);
      what = $sformatf("%s %s sweep %0d, hiding %0d", job.set, mul_op_name(job.opcode), index,
                       job.hiding);
      $display("RESEED %s: bound %0d, %0d steps since the last reseed at the start, %s, %0d %s",
               what, bound, run.steps_before,
               run.words_before == 0 ? "no reseed ahead" :
               $sformatf("a reseed ahead opened at %0d steps", run.steps_at_reseed),
               run.reseeds, "reseeds in the sweep");
      if (bound > limit)
        fail($sformatf("%s: bound %0d is above the limit %0d", what, bound, limit));
      if (run.reseeds != 0)
        fail($sformatf("%s: %0d reseeds opened inside the sweep at the limit %0d", what,
                       run.reseeds, limit));
      if (run.words_before != 0 && run.words_before != PrngSeedWords)
        fail($sformatf("%s: %0d entropy words ahead of the start", what, run.words_before));
      if (run.words_before == 0 && run.steps_before + bound > limit)
        fail($sformatf("%s: %0d steps left before the limit, fewer than the bound, and no %s",
                       what, limit - run.steps_before, "reseed ahead of the start"));
      if (run.words_before != 0 && run.steps_at_reseed + bound <= limit)
        fail($sformatf("%s: reseed ahead of the start with %0d steps left", what,
                       limit - run.steps_at_reseed));
      if (run.words_before != 0 && run.steps_at_reseed < limit) job_ahead++;
      job_inside += run.reseeds;
    end
    $display("RESEEDS %s %s hiding %0d: %0d sweeps, %0d reseeds inside them, %0d early %s",
             job.set, mul_op_name(job.opcode), job.hiding, job.runs, job_inside, job_ahead,
             "reseeds ahead of them");
    early += job_ahead;
    in_sweeps += job_inside;
  endfunction

  // Key generation and encapsulation at every parameter set at four lanes, with and without
  // hiding, at the reset value of RESEED_LIMIT. Each job starts from its own reseed, so the early
  // reseeds come from the steps taken earlier in the job: the sampling ahead of an HQC-5 key
  // generation, and the first product of an encapsulation at HQC-3 and HQC-5.
  task automatic test_mul_reseed_sweeps();
    string sets[6] = '{"kg_param_hqc1", "kg_param_hqc1w", "kg_param_hqc3", "kg_param_hqc3w",
                       "kg_param_hqc5", "kg_param_hqc5w"};
    logic [31:0] limit;
    int unsigned early;
    int unsigned in_sweeps;
    int unsigned jobs;
    mul_setup(100000 + 2 * $size(sets) * 300000);
    u_mem.cfg.zero_wait();
    u_entropy.cfg.valid_pct = 100;
    reg_read(RegReseedLimit, limit);
    if (limit != ResetReseedLimit)
      fail($sformatf("RESEED_LIMIT reads %0d after reset, expected %0d", limit, ResetReseedLimit));
    early = 0;
    in_sweeps = 0;
    jobs = 0;
    foreach (sets[i]) begin
      for (int unsigned hiding = 0; hiding < 2; hiding++) begin
        mul_job_t keys;
        mul_job_t job;
        mul_job(sets[i], 2, hiding, {$urandom, $urandom}, StOk, keys);
        mul_print(keys);
        if (keys.status != StOk) continue;
        mul_check_run(keys);
        mul_check_reseeds(keys, limit, early, in_sweeps);
        mul_encaps_post(keys, 2, hiding, {$urandom, $urandom}, job);
        mul_finish(job, StOk);
        mul_print(job);
        if (job.status != StOk) continue;
        for (int unsigned index = 0; index < job.runs; index++) mul_check_run(job, index);
        mul_check_reseeds(job, limit, early, in_sweeps);
        jobs += 2;
      end
    end
    $display("RESEEDS over %0d jobs at the limit %0d: %0d inside sweeps, %0d early ahead of them",
             jobs, limit, in_sweeps, early);
    if (early == 0) fail("no early reseed seen ahead of a multiplication");
  endtask

  // unit enables between a post and its record, for jobs that must not reach the datapath
  longint unsigned mul_unit_cycles = 0;

  always @(posedge clk) if (rst_n && dut.seq_all_unit_en != '0) mul_unit_cycles++;

  // entropy stalls, reseeds and an alarm in the middle of sweeps
  task automatic test_mul_stall(input bit hiding);
    mul_job_t job;
    longint unsigned raised;
    mul_setup(1200000);
    u_mem.cfg.backpressure(90);

    // a reseed falls due at every boundary, and the source stops for 3,000 cycles in the sweep
    u_entropy.cfg.valid_pct = 100;
    reg_write(RegReseedLimit, 32'd16);
    mul_post("kg_param_hqc1", mul_block["kg_param_hqc1"], 2, hiding, {$urandom, $urandom}, job);
    wait (mul_active);
    wait_cycles(1500);
    u_entropy.cfg.valid_pct = 0;
    wait_cycles(3000);
    u_entropy.cfg.valid_pct = 100;
    mul_finish(job, StOk);
    mul_print(job);
    if (job.status == StOk) mul_check_run(job);
    if (job.run.field_idle < 2000)
      fail($sformatf("the sweep went on through the entropy stall, %0d cycles without bits",
                     job.run.field_idle));

    // the alarm comes while the sweep waits for entropy, the record once the input falls
    mul_post("kg_param_hqc1w", mul_block["kg_param_hqc1w"], 1, hiding, {$urandom, $urandom}, job);
    wait (mul_active);
    wait_cycles(1200);
    u_entropy.cfg.valid_pct = 0;
    wait_cycles(400);
    #3;
    alarm = 1'b1;
    raised = cycle;
    wait_cycles(3000);
    expect_quiet(MulCtx, 10, "record while the alarm input is high");
    if (mul_active) fail("multiplier run not cleared by the alarm");
    alarm = 1'b0;
    u_entropy.cfg.valid_pct = 100;
    mul_finish(job, StAlarm, 50000);
    if (job.runs != 1 || job.run.done || job.run.stop < raised)
      fail($sformatf("%0d multiplier runs in the alarmed job, %s", job.runs,
                     job.run.done ? "one ended with done" : "none ended with done"));
    if (u_mem.outstanding() != 0) fail("memory transactions left open after the alarm");
    reg_write(RegAlarmClear, 32'h1);
    reg_expect(RegStatus, 32'h0, 32'h3, "STATUS after ALARM_CLEAR");

    // short reseed limits with a slow source and a long stall in each sweep (R3)
    for (int unsigned lanes_log2 = 0; lanes_log2 < 3; lanes_log2++) begin
      int unsigned agreed;
      int unsigned limit;
      limit = lanes_log2 == 1 ? 16 : 5;
      reg_write(RegReseedLimit, limit);
      u_entropy.cfg.valid_pct = 40;
      agreed = sb_jobs_agreed;
      mul_post("kg_param_hqc1", mul_block["kg_param_hqc1"], lanes_log2, hiding,
               {$urandom, $urandom}, job);
      wait (mul_active);
      wait_cycles(700 + 300 * lanes_log2);
      u_entropy.cfg.valid_pct = 0;
      wait_cycles(2000);
      u_entropy.cfg.valid_pct = 40;
      mul_finish(job, StOk);
      mul_print(job);
      if (job.status == StOk) mul_check_run(job);
      $display("R3: lanes %0d hiding %0d limit %0d: %0d reseeds, %0d at chunk boundaries, %0d %s",
               job.lanes, hiding, limit, job.run.reseeds, job.run.reseeds_chunk,
               job.run.reseeds_unaligned, "between them");
      if (job.run.reseeds < 2 || job.run.reseeds_chunk == 0 || job.run.reseeds_unaligned != 0)
        fail($sformatf("R3 at %0d lanes: %0d reseeds in the sweep, %0d at chunk boundaries, %0d %s",
                       job.lanes, job.run.reseeds, job.run.reseeds_chunk,
                       job.run.reseeds_unaligned, "between them"));
      if (sb_jobs_agreed != agreed + 1)
        fail($sformatf("R3 at %0d lanes: outputs not found equal to the model's", job.lanes));
    end
    reg_write(RegReseedLimit, ResetReseedLimit);
  endtask

  // hiding needs m of 16 or more (R5); the small jobs also run with a long read latency
  typedef struct {
    int unsigned n;
    int unsigned lanes_log2;
    bit hiding;
    int unsigned status;
  } mul_param_case_t;

  task automatic test_mul_param();
    mul_param_case_t cases[6] = '{
        '{960, 2, 1'b1, StParam},
        '{960, 0, 1'b1, StParam},
        '{384, 1, 1'b1, StParam},
        '{960, 2, 1'b0, StOk},
        '{961, 2, 1'b1, StOk},
        '{961, 0, 1'b1, StOk}
    };
    longint unsigned ar_cycle[$];
    int unsigned gaps;
    int unsigned short_gaps;
    int unsigned peak_reads;
    mul_job_t job;
    mul_setup(400000);
    load_cases();
    u_mem.read_latency = 40;
    gaps = 0;
    short_gaps = 0;
    peak_reads = 0;
    fork
      forever begin
        @(posedge clk);
        if (u_mem.reads_outstanding > peak_reads) peak_reads = u_mem.reads_outstanding;
        if (m_axi_arvalid && m_axi_arready) ar_cycle.push_back(cycle);
        if (m_axi_rvalid && m_axi_rready && ar_cycle.size() != 0) begin
          if (cycle - ar_cycle[0] < u_mem.read_latency) short_gaps++;
          gaps++;
          void'(ar_cycle.pop_front());
          while (!(m_axi_rvalid && m_axi_rready && m_axi_rlast)) @(posedge clk);
        end
      end
    join_none

    foreach (cases[i]) begin
      dpk_tb_param_t p;
      longint unsigned unit_mark;
      int unsigned entropy_mark;
      string what;
      p = param_small;
      p.n = cases[i].n;
      set_barrett(p);
      p.layout = default_layout(p.n, p.l);
      what = $sformatf("n %0d (m = %0d)", p.n, words_of(p.n));
      unit_mark = mul_unit_cycles;
      entropy_mark = u_entropy.cfg.taken.size();
      mul_post(what, param_block(p), cases[i].lanes_log2, cases[i].hiding, {$urandom, $urandom},
               job);
      mul_finish(job, cases[i].status, 100000);
      mul_print(job);
      if (job.status == StOk) mul_check_run(job);
      if (cases[i].status != StOk && (mul_unit_cycles != unit_mark
                                      || u_entropy.cfg.taken.size() != entropy_mark))
        fail($sformatf("%s: %0d cycles with unit enables and %0d entropy words before PARAM", what,
                       mul_unit_cycles - unit_mark, u_entropy.cfg.taken.size() - entropy_mark));
    end
    disable fork;

    // the memory model's own knobs
    $display("memory: %0d read bursts, %0d with a first beat within %0d cycles, at most %0d %s",
             gaps, short_gaps, u_mem.read_latency, peak_reads, "outstanding");
    if (gaps == 0 || short_gaps != 0 || peak_reads == 0 || u_mem.reads_outstanding != 0)
      fail("read latency or outstanding read count of the memory model wrong");
    u_mem.read_latency = 0;
  endtask

