  // key generation, encapsulation and decapsulation with a one-word message (k = 8), each against
  // the reference model, and the entropy words of every secret draw placed apart by the PRNG checker
  int unsigned secret_share0_words = 0;
  int unsigned secret_share1_words = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_prng.u_prng_chk.word_used) begin
      if (dut.u_prng.u_prng_chk.draw_share0_word) secret_share0_words++;
      if (dut.u_prng.u_prng_chk.draw_share1_word) secret_share1_words++;
    end
  end

  task automatic secret_job(input int unsigned ctx, input int unsigned opcode,
                            input int unsigned tag, input dpk_tb_param_t p,
                            input int unsigned share_words, input string what);
    dpk_tb_desc_t d;
    dpk_tb_cpl_t cpl;
    sb_job_t check;
    int unsigned slot;
    int unsigned entropy_mark;
    int unsigned share0_mark;
    int unsigned share1_mark;
    longint unsigned image_end;
    d = job_desc(ctx, opcode, tag);
    if (opcode != OpEncaps) begin
      u_mem.store.forget(d.addr[2], DkBytes);
      u_mem.store.forget(d.addr[3], DkBytes);
    end
    if (opcode != OpKeygen) begin
      u_mem.store.forget(d.addr[5], KeyBytes);
      u_mem.store.forget(d.addr[6], KeyBytes);
    end
    if (opcode == OpEncaps) u_mem.store.forget(d.addr[4], span_of(ct_bytes(p.n, p.l)));
    entropy_mark = u_entropy.cfg.taken.size();
    share0_mark = secret_share0_words;
    share1_mark = secret_share1_words;
    post(ctx, desc_block(d), slot);
    wait_cpl(ctx, cpl, 400000);
    if (cpl.w0 == '1) return;
    // one image from ek to the end of the ciphertext holds every buffer the job reads
    image_end = d.addr[1] - OffEk + OffCt + span_of(ct_bytes(p.n, p.l));
    check = sb_model_job(ctx, desc_block(d), param_block(p), slot, StOk, what);
    sb_image(check, d.addr[1], (image_end - d.addr[1]) / 8);
    sb_entropy_taken(check, entropy_mark, u_entropy.cfg.taken.size());
    sb_check(check, cpl);
    if (secret_share0_words - share0_mark != share_words
        || secret_share1_words - share1_mark != share_words)
      fail($sformatf("%s: %0d share-0 and %0d share-1 entropy words, expected %0d each", what,
                     secret_share0_words - share0_mark, secret_share1_words - share1_mark,
                     share_words));
    $display("%s: %0d cycles, %0d entropy words", what, cpl.cycles,
             u_entropy.cfg.taken.size() - entropy_mark);
  endtask

  task automatic test_secret_word();
    dpk_tb_param_t p;
    dpk_tb_block_t block;
    int unsigned ctx;
    cycle_budget = 1200000;
    ctx = 6;
    load_cases();
    load_param("top_param_k8.hex", p, block);
    if (p.k != 8) fail($sformatf("top_param_k8.hex holds k = %0d", p.k));
    put_param(ctx, 0, p);
    ctx_open(ctx, 8, 8);
    u_mem.cfg.backpressure(70);
    u_entropy.cfg.valid_pct = 60;
    u_key.cfg.beats.delete();
    secret_job(ctx, OpKeygen, 32'h5E00_0001, p, 2 * ((p.layout[1][53:48] + 7) / 8), "keygen k = 8");
    secret_job(ctx, OpEncaps, 32'h5E00_0002, p, 1, "encaps k = 8");
    secret_job(ctx, OpDecaps, 32'h5E00_0003, p, 0, "decaps k = 8");
  endtask
