  // PRNG steps of an HQC-1 key generation, encapsulation and decapsulation at four lanes, counted
  // from the post to the record; the steps taken while the Reed-Muller decoder is enabled are
  // counted apart
  longint unsigned steps_draw = 0;
  longint unsigned steps_warm = 0;
  longint unsigned steps_decoder = 0;
  longint unsigned steps_rm_draws = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_prng.step_draw) steps_draw++;
      if (dut.u_prng.step_warm) steps_warm++;
      if (dut.u_prng.step_draw && dut.seq_all_unit_en[UnitRm]) steps_decoder++;
      if (dut.rm_prng_draw) steps_rm_draws++;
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
