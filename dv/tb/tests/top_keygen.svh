  function automatic bit range_written(longint unsigned addr, int unsigned bytes);
    for (longint unsigned a = addr; a < addr + bytes; a++) if (!u_mem.store.written(a)) return 1'b0;
    return 1'b1;
  endfunction

  // where a job stands, for a report on a hang
  task automatic report_progress(input int unsigned ctx, input int unsigned mark,
                                 input int unsigned entropy_mark);
    logic [31:0] global_status;
    logic [31:0] ctx_status;
    reg_read(RegStatus, global_status);
    reg_read(ctx_reg(ctx, CtxStatus), ctx_status);
    $display("progress: STATUS 0x%08h, context STATUS 0x%08h, unit enables 0x%03h",
             global_status, ctx_status, dut.seq_all_unit_en);
    $display("progress: %0d entropy words taken, %0d bursts, %0d write beats",
             u_entropy.cfg.taken.size() - entropy_mark, bus_mark() - mark,
             u_mem.store.wbeats.size());
    for (int unsigned i = mark; i < bus_mark(); i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      $display("progress: cycle %0d %s id %0d 0x%08h %0d beats resp %b", b.cycle,
               b.write ? "write" : "read", b.id, b.addr, b.beats, b.resp);
    end
  endtask

  // one keygen with one lane at the smallest parameter set
  task automatic test_keygen();
    int unsigned ctx;
    int unsigned slot;
    int unsigned mark;
    int unsigned entropy_mark;
    int unsigned m;
    int unsigned ek_len;
    longint unsigned ek;
    longint unsigned dk0;
    longint unsigned dk1;
    dpk_tb_desc_t d;
    dpk_tb_cpl_t cpl;
    logic [63:0] share0[12];
    logic [63:0] share1[12];
    logic [63:0] last_word;
    bit differ;
    bit nonzero0;
    bit nonzero1;
    sb_job_t check;

    cycle_budget = 400000;
    ctx = 0;
    load_cases();
    m = words_of(param_hqc1.n);
    ek_len = ek_bytes(param_hqc1.n);

    // ek crosses a 4 KB boundary so the manager has to split its bursts
    ek = region(ctx) + 64'h6C00;
    dk0 = region(ctx) + 64'h7800;
    dk1 = region(ctx) + 64'h7900;
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 8, 8);
    u_mem.cfg.backpressure(80);
    u_entropy.cfg.valid_pct = 80;
    u_entropy.cfg.seed = 64'h0123_4567_89AB_CDEF;

    d = job_desc(ctx, OpKeygen, 32'h4B47_0001);
    d.addr[1] = ek;
    d.addr[2] = dk0;
    d.addr[3] = dk1;
    mark = bus_mark();
    entropy_mark = u_entropy.cfg.taken.size();
    post(ctx, desc_block(d), slot);
    wait_cpl(ctx, cpl, 300000);
    if (cpl.w0 == '1) begin
      report_progress(ctx, mark, entropy_mark);
      return;
    end
    check = sb_model_job(ctx, desc_block(d), param_block(param_hqc1), slot, StOk, "keygen");
    sb_entropy_taken(check, entropy_mark, u_entropy.cfg.taken.size());
    check.dump_label = $sformatf("top_keygen %0d %0d", ctx, slot);
    sb_check(check, cpl);
    $display("keygen: %0d cycles from admission to completion", cpl.cycles);

    // buffers written in full, nothing else touched
    if (!range_written(ek, ek_len)) fail("ek buffer not written in full");
    if (!range_written(dk0, DkBytes)) fail("dk share 0 not written in full");
    if (!range_written(dk1, DkBytes)) fail("dk share 1 not written in full");
    for (int unsigned i = mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      longint unsigned hi;
      b = u_mem.store.bursts[i];
      hi = b.addr + 8 * b.beats;
      if (b.write && !((b.addr >= ek && hi <= ek + span_of(ek_len))
                       || (b.addr >= dk0 && hi <= dk0 + DkBytes)
                       || (b.addr >= dk1 && hi <= dk1 + DkBytes)
                       || (b.addr >= fw_cpl_base[ctx] && hi <= fw_cpl_base[ctx] + 16 * 8)))
        fail($sformatf("keygen wrote %0d beats at 0x%08h", b.beats, b.addr));
      if (!b.write && !((b.addr >= region(ctx) + OffParam && hi <= region(ctx) + OffParam + 128)
                        || (b.addr >= fw_desc_base[ctx] && hi <= fw_desc_base[ctx] + 128 * 8)))
        fail($sformatf("keygen read %0d beats at 0x%08h", b.beats, b.addr));
    end

    // s has no bits at or above n
    last_word = u_mem.store.read64(ek + 32 + 8 * (m - 1));
    if ((last_word >> (param_hqc1.n % 64)) != 0)
      fail($sformatf("s word %0d has bits above n: 0x%016h", m - 1, last_word));

    // dk shares differ, and seed_KEM and sigma recombine to the entropy draws
    differ = 1'b0;
    nonzero0 = 1'b0;
    nonzero1 = 1'b0;
    for (int i = 0; i < 12; i++) begin
      share0[i] = u_mem.store.read64(dk0 + 8 * i);
      share1[i] = u_mem.store.read64(dk1 + 8 * i);
      if (share0[i] != share1[i]) differ = 1'b1;
      if (share0[i] != 0) nonzero0 = 1'b1;
      if (share1[i] != 0) nonzero1 = 1'b1;
    end
    if (!differ) fail("dk shares are equal");
    if (!nonzero0 || !nonzero1) fail("a dk share is all zero");
    if (u_entropy.cfg.taken.size() < entropy_mark + PrngSeedWords + 18)
      fail($sformatf("keygen took %0d entropy words", u_entropy.cfg.taken.size() - entropy_mark));
    else begin
      for (int j = 0; j < 4; j++) begin
        logic [63:0] seed_kem;
        logic [63:0] sigma;
        seed_kem = u_entropy.cfg.taken[entropy_mark + 24 + j]
            ^ u_entropy.cfg.taken[entropy_mark + 29 + j];
        sigma = u_entropy.cfg.taken[entropy_mark + 33 + j]
            ^ u_entropy.cfg.taken[entropy_mark + 38 + j];
        if ((share0[8+j] ^ share1[8+j]) != seed_kem)
          fail($sformatf("seed_KEM word %0d does not match the entropy draw", j));
        if ((share0[4+j] ^ share1[4+j]) != sigma)
          fail($sformatf("sigma word %0d does not match the entropy draw", j));
      end
    end
    if (u_key.cfg.beats.size() != 0) fail("keygen used the key port");
  endtask

  // health test on repeated entropy words, ENTROPY_CUTOFF 0 acting as 2
  task automatic test_entropy();
    int unsigned ctx;
    int unsigned slot;
    int unsigned entropy_mark;
    dpk_tb_cpl_t cpl;
    cycle_budget = 300000;
    ctx = 3;
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 8, 8);

    // sixteen equal words at the default cutoff
    entropy_mark = u_entropy.cfg.taken.size();
    u_entropy.cfg.repeat_after = u_entropy.cfg.index + 4;
    post(ctx, desc_block(job_desc(ctx, OpKeygen, 32'hE7_0001)), slot);
    wait_cpl(ctx, cpl, 100000);
    expect_cpl(cpl, ctx, 32'hE7_0001, StEntropy, OpKeygen, slot, "run of 16 at cutoff 16");
    if (u_entropy.cfg.taken.size() < entropy_mark + 20)
      fail($sformatf("ENTROPY after %0d words", u_entropy.cfg.taken.size() - entropy_mark));
    reg_expect(ctx_reg(ctx, CtxCtrl), 32'h1, 32'h1, "context enabled after ENTROPY");

    // two equal words are enough at cutoff 0
    reg_write(RegEntropyCutoff, 32'd0);
    u_entropy.cfg.repeat_after = u_entropy.cfg.index + 6;
    post(ctx, desc_block(job_desc(ctx, OpKeygen, 32'hE7_0002)), slot);
    wait_cpl(ctx, cpl, 100000);
    expect_cpl(cpl, ctx, 32'hE7_0002, StEntropy, OpKeygen, slot, "run of 2 at cutoff 0");

    // distinct words pass at cutoff 0
    u_entropy.cfg.repeat_after = 0;
    post(ctx, desc_block(job_desc(ctx, OpKeygen, 32'hE7_0003)), slot);
    wait_cpl(ctx, cpl, 200000);
    expect_cpl(cpl, ctx, 32'hE7_0003, StOk, OpKeygen, slot, "distinct words at cutoff 0");

    // at cutoff 2, and 1 acting as 2, every pair trips the test, also around the spacer words
    // between the two shares of seed_KEM (28) and sigma (37)
    begin
      logic [63:0] result[$];
      int unsigned entropy_used;
      int unsigned copies[4] = '{26, 28, 29, 38};
      int unsigned expected[4] = '{StEntropy, StEntropy, StEntropy, StEntropy};
      reg_write(RegEntropyCutoff, 32'd2);
      foreach (copies[i]) begin
        u_entropy.cfg.copy_index = copies[i];
        keygen_job(ctx, 0, 32'hE7_0010 + copies[i], expected[i], result, entropy_used);
      end
      reg_write(RegEntropyCutoff, 32'd1);
      u_entropy.cfg.copy_index = 30;
      keygen_job(ctx, 0, 32'hE7_0020, StEntropy, result, entropy_used);
      u_entropy.cfg.copy_index = 0;
    end
    reg_write(RegEntropyCutoff, 32'd16);
  endtask

  // one keygen from a restarted entropy sequence; result holds ek, then dk share 0 xor share 1
  task automatic keygen_job(input int unsigned ctx, input int unsigned flags, input int unsigned tag,
                            input int unsigned status, output logic [63:0] result[$],
                            output int unsigned entropy_used);
    dpk_tb_desc_t d;
    dpk_tb_cpl_t cpl;
    int unsigned slot;
    int unsigned entropy_mark;
    int unsigned ek_len;
    ek_len = ek_bytes(param_hqc1.n);
    d = job_desc(ctx, OpKeygen, tag);
    d.flags = flags;
    u_mem.store.forget(d.addr[1], ek_len);
    u_mem.store.forget(d.addr[2], DkBytes);
    u_mem.store.forget(d.addr[3], DkBytes);
    u_entropy.cfg.seed = 64'h0F1E_2D3C_4B5A_6978;
    u_entropy.cfg.restart = 1'b1;
    wait_cycles(3);
    entropy_mark = u_entropy.cfg.taken.size();
    post(ctx, desc_block(d), slot);
    wait_cpl(ctx, cpl, 300000);
    expect_cpl(cpl, ctx, tag, status, OpKeygen, slot, $sformatf("keygen with flags 0x%02h", flags));
    entropy_used = u_entropy.cfg.taken.size() - entropy_mark;
    result.delete();
    if (status != StOk) return;
    if (entropy_used < PrngSeedWords + 16)
      fail($sformatf("keygen with flags 0x%02h ended OK after %0d entropy words in %0d cycles",
                     flags, entropy_used, cpl.cycles));
    if (!range_written(d.addr[1], ek_len)) fail("ek buffer not written in full");
    if (!range_written(d.addr[2], DkBytes) || !range_written(d.addr[3], DkBytes))
      fail("dk buffers not written in full");
    for (int unsigned i = 0; i < span_of(ek_len) / 8; i++)
      result.push_back(u_mem.store.read64(d.addr[1] + 8 * i));
    for (int unsigned i = 0; i < 12; i++)
      result.push_back(u_mem.store.read64(d.addr[2] + 8 * i) ^ u_mem.store.read64(d.addr[3] + 8 * i));
  endtask

  // lanes, hiding and reseeds change the cycle count and nothing else
  task automatic test_keygen_equiv(input bit hiding);
    int unsigned ctx;
    logic [63:0] reference[$];
    logic [63:0] result[$];
    int unsigned reference_entropy;
    int unsigned entropy_used;
    int unsigned flags[4];
    cycle_budget = 1500000;
    ctx = 4;
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 8, 8);
    u_mem.cfg.backpressure(70);
    u_entropy.cfg.valid_pct = 90;

    keygen_job(ctx, desc_flags(0, 1'b0, 1'b0, 1'b0), 32'hEC00_0000, StOk, reference,
               reference_entropy);
    if (hiding)
      flags = '{desc_flags(0, 1'b1, 1'b0, 1'b0), desc_flags(1, 1'b1, 1'b0, 1'b0),
                desc_flags(2, 1'b1, 1'b0, 1'b0), desc_flags(0, 1'b1, 1'b0, 1'b0)};
    else
      flags = '{desc_flags(1, 1'b0, 1'b0, 1'b0), desc_flags(2, 1'b0, 1'b0, 1'b0),
                desc_flags(1, 1'b0, 1'b0, 1'b0), desc_flags(0, 1'b0, 1'b0, 1'b0)};
    foreach (flags[i]) begin
      int unsigned differ;
      if (i == 3) reg_write(RegReseedLimit, 32'd2);
      keygen_job(ctx, flags[i], 32'hEC00_0001 + i, StOk, result, entropy_used);
      differ = 0;
      foreach (reference[j]) if (j >= result.size() || result[j] !== reference[j]) differ++;
      if (differ != 0)
        fail($sformatf("keygen with flags 0x%02h%s differs in %0d of %0d words", flags[i],
                       i == 3 ? " and reseed limit 2" : "", differ, reference.size()));
    end
    if (entropy_used <= reference_entropy)
      fail($sformatf("reseed limit 2 took %0d entropy words, limit %0d took %0d", entropy_used,
                     ResetReseedLimit, reference_entropy));
    reg_write(RegReseedLimit, ResetReseedLimit);
  endtask

  // error responses on the output buffers of a running job
  task automatic test_bus_job();
    int unsigned ctx;
    int unsigned entropy_used;
    logic [63:0] result[$];
    dpk_tb_desc_t d;
    cycle_budget = 600000;
    ctx = 5;
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 8, 8);
    u_mem.cfg.backpressure(80);
    d = job_desc(ctx, OpKeygen, 0);

    u_mem.cfg.err_resp = RespSlvErr;
    u_mem.cfg.err_lo = d.addr[1] + 64;
    u_mem.cfg.err_hi = d.addr[1] + 72;
    keygen_job(ctx, 0, 32'hBE00_0001, StBus, result, entropy_used);
    if (u_mem.outstanding() != 0) fail("bursts left open after the bus error on ek");

    u_mem.cfg.err_resp = RespDecErr;
    u_mem.cfg.err_lo = d.addr[3];
    u_mem.cfg.err_hi = d.addr[3] + 8;
    keygen_job(ctx, 0, 32'hBE00_0002, StBus, result, entropy_used);
    if (u_mem.outstanding() != 0) fail("bursts left open after the bus error on dk share 1");

    // the next job is unaffected
    u_mem.cfg.err_hi = 0;
    keygen_job(ctx, 0, 32'hBE00_0003, StOk, result, entropy_used);
  endtask

  // register and memory writes during a job leave that job alone
  task automatic test_snapshot();
    int unsigned ctx;
    int unsigned slot;
    int unsigned entropy_used;
    logic [63:0] reference[$];
    logic [63:0] result[$];
    longint unsigned old_cpl;
    dpk_tb_desc_t d;
    dpk_tb_cpl_t cpl;
    dpk_tb_block_t garbage;
    cycle_budget = 400000;
    ctx = 6;
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 8, 8);
    keygen_job(ctx, 0, 32'h5A00_0001, StOk, reference, entropy_used);

    // the same job again, with its window, record ring, descriptor and parameter block changed
    d = job_desc(ctx, OpKeygen, 32'h5A00_0002);
    u_mem.store.forget(d.addr[1], ek_bytes(param_hqc1.n));
    u_entropy.cfg.seed = 64'h0F1E_2D3C_4B5A_6978;
    u_entropy.cfg.restart = 1'b1;
    wait_cycles(3);
    old_cpl = fw_cpl_base[ctx] + 16 * fw_cpl_head[ctx];
    post(ctx, desc_block(d), slot);
    entropy_used = u_entropy.cfg.taken.size();
    reg_poll(ctx_reg(ctx, CtxStatus), 32'h1, 32'h1, 5000, "second keygen running");

    // the reseed starts once the descriptor and the parameter block have been read
    while (u_entropy.cfg.taken.size() <= entropy_used) wait_cycles(1);
    reg_write(ctx_reg(ctx, CtxWinEnd), 32'(region(ctx)));
    reg_write(ctx_reg(ctx, CtxCplBase), 32'(region(ctx) + OffCpl + 64'h800));
    reg_write(RegEntropyCutoff, 32'd0);
    foreach (garbage[i]) garbage[i] = 64'hFFFF_FFFF_FFFF_FFFF;
    u_mem.store.write_block(fw_desc_base[ctx] + 128 * slot, garbage);
    u_mem.store.write_block(d.addr[0], garbage);

    reg_poll(ctx_reg(ctx, CtxCplTail), 32'hFFFF, 32'(fw_cpl_head[ctx] + 1), 200000,
             "record of the second keygen");
    cpl = cpl_decode(u_mem.store.read64(old_cpl), u_mem.store.read64(old_cpl + 8));
    expect_cpl(cpl, ctx, 32'h5A00_0002, StOk, OpKeygen, slot, "keygen with registers changed");
    result.delete();
    for (int unsigned i = 0; i < span_of(ek_bytes(param_hqc1.n)) / 8; i++)
      result.push_back(u_mem.store.read64(d.addr[1] + 8 * i));
    foreach (result[i]) begin
      if (result[i] !== reference[i]) begin
        fail($sformatf("ek word %0d differs from the undisturbed job", i));
        break;
      end
    end
    if (bursts_touching(0, region(ctx) + OffCpl + 64'h800, region(ctx) + OffCpl + 64'h900) != 0)
      fail("record written to the new completion base");

    // the next admission sees the empty window
    fw_cpl_head[ctx]++;
    reg_write(ctx_reg(ctx, CtxCplHead), fw_cpl_head[ctx]);
    put_param(ctx, 0, param_hqc1);
    post(ctx, desc_block(job_desc(ctx, OpKeygen, 32'h5A00_0003)), slot);
    reg_poll(ctx_reg(ctx, CtxStatus), 32'h8, 32'h8, 4000, "ring fault after the window change");
    reg_write(RegEntropyCutoff, 32'd16);
  endtask
