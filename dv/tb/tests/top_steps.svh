  // PRNG steps of an HQC-1 key generation, encapsulation and decapsulation at four lanes, counted
  // from the post to the record; the steps taken while the Reed-Muller decoder is enabled are
  // counted apart, with the decoder's draws, the steps that its draws end and the cycles in which
  // another unit draws
  longint unsigned steps_draw = 0;
  longint unsigned steps_warm = 0;
  longint unsigned steps_decoder = 0;
  longint unsigned steps_rm_draws = 0;
  longint unsigned steps_rm_ends = 0;
  longint unsigned steps_other_draws = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_prng.step_draw) steps_draw++;
      if (dut.u_prng.step_warm) steps_warm++;
      if (dut.u_prng.step_draw && dut.seq_all_unit_en[UnitRm]) steps_decoder++;
      if (dut.rm_prng_draw) steps_rm_draws++;
      if (dut.rm_prng_draw && dut.u_prng.step_draw) steps_rm_ends++;
      if (dut.seq_all_unit_en[UnitRm] && (dut.keccak_prng_draw || dut.samp_prng_draw ||
          dut.rs_prng_draw || dut.cmp_prng_draw || dut.mul_prng_draw))
        steps_other_draws++;
    end
  end

  task automatic steps_job(input int unsigned ctx, input int unsigned opcode,
                           input int unsigned tag, output logic [255:0] key);
    dpk_tb_desc_t d;
    dpk_tb_cpl_t cpl;
    int unsigned slot;
    int unsigned entropy_mark;
    longint unsigned draw_mark;
    longint unsigned warm_mark;
    longint unsigned rm_mark;
    longint unsigned decoder_mark;
    longint unsigned rm_end_mark;
    longint unsigned other_mark;
    longint unsigned rm_draws;
    longint unsigned rm_ends;
    longint unsigned decoder_steps;
    longint unsigned other_draws;
    string what;
    what = (opcode == OpKeygen) ? "keygen" : (opcode == OpEncaps) ? "encaps" : "decaps";
    d = job_desc(ctx, opcode, tag);
    d.flags = desc_flags(2, 1'b0, opcode != OpKeygen, 1'b0);
    if (opcode != OpKeygen) begin
      u_mem.store.forget(d.addr[5], KeyBytes);
      u_mem.store.forget(d.addr[6], KeyBytes);
    end
    entropy_mark = u_entropy.cfg.taken.size();
    draw_mark = steps_draw;
    warm_mark = steps_warm;
    rm_mark = steps_rm_draws;
    decoder_mark = steps_decoder;
    rm_end_mark = steps_rm_ends;
    other_mark = steps_other_draws;
    post(ctx, desc_block(d), slot);
    wait_cpl(ctx, cpl, 400000);
    if (cpl.w0 == '1) return;
    expect_cpl(cpl, ctx, tag, StOk, opcode, slot, what);
    $display("PRNG STEPS %s n %0d: %0d steps with a draw, %0d warm-up steps, %0d %s, %s, %s",
             what, param_hqc1.n, steps_draw - draw_mark, steps_warm - warm_mark,
             steps_decoder - decoder_mark, "while the Reed-Muller decoder runs",
             $sformatf("%0d Reed-Muller draws", steps_rm_draws - rm_mark),
             $sformatf("%0d cycles, %0d entropy words", cpl.cycles,
                       u_entropy.cfg.taken.size() - entropy_mark));
    if (steps_draw == draw_mark) fail($sformatf("%s: no PRNG step counted", what));
    // the decoder takes a step in dpk_prng_pkg::RmWindows windows and the last one ends it; every
    // other step while it is enabled comes from a cycle in which another unit draws, which ends
    // the step the decoder holds after its last draw
    rm_draws = steps_rm_draws - rm_mark;
    rm_ends = steps_rm_ends - rm_end_mark;
    decoder_steps = steps_decoder - decoder_mark;
    other_draws = steps_other_draws - other_mark;
    $display("PRNG STEPS %s: %0d steps ended by a decoder draw, %0d cycles with another draw %s",
             what, rm_ends, other_draws, "while the decoder is enabled");
    if (rm_ends != rm_draws / dpk_prng_pkg::RmWindows)
      fail($sformatf("%s: %0d decoder draws ended %0d steps, expected %0d", what, rm_draws,
                     rm_ends, rm_draws / dpk_prng_pkg::RmWindows));
    if (decoder_steps != rm_ends + other_draws)
      fail($sformatf("%s: %0d steps while the decoder runs, from %0d decoder steps and %0d %s",
                     what, decoder_steps, rm_ends, other_draws, "cycles with another draw"));
    if (opcode == OpDecaps && rm_draws == 0) fail("decapsulation: the decoder drew nothing");
    key = '0;
    if (opcode != OpKeygen)
      for (int j = 0; j < 4; j++)
        key[64*j+:64] = u_mem.store.read64(d.addr[5] + 8 * j) ^ u_mem.store.read64(d.addr[6] + 8 * j);
  endtask

  task automatic test_decaps_steps();
    int unsigned ctx;
    logic [255:0] key_encaps;
    logic [255:0] key_decaps;
    cycle_budget = 500000;
    ctx = 7;
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 8, 8);
    u_mem.cfg.zero_wait();
    u_entropy.cfg.valid_pct = 100;
    steps_job(ctx, OpKeygen, 32'h57E0_0001, key_encaps);
    steps_job(ctx, OpEncaps, 32'h57E0_0002, key_encaps);
    steps_job(ctx, OpDecaps, 32'h57E0_0003, key_decaps);
    if (key_decaps != key_encaps) fail("decapsulation returned another key than encapsulation");
  endtask
