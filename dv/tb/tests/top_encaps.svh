  // encapsulation with the key sent to memory and to the key port, on the ek of a keygen
  task automatic test_encaps();
    int unsigned ctx;
    int unsigned slot;
    int unsigned entropy_used;
    int unsigned entropy_mark;
    int unsigned words;
    logic [63:0] keygen_result[$];
    logic [255:0] key_mem;
    longint unsigned last_key_write;
    dpk_tb_desc_t d;
    dpk_tb_cpl_t cpl;
    sb_job_t check;
    cycle_budget = 800000;
    ctx = 9;
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 8, 8);
    u_mem.cfg.backpressure(80);
    u_key.cfg.ready_pct = 40;
    keygen_job(ctx, 0, 32'hEE00_0001, StOk, keygen_result, entropy_used);

    d = job_desc(ctx, OpEncaps, 32'hEE00_0002);
    d.flags = desc_flags(0, 1'b0, 1'b1, 1'b1);
    words = span_of(ct_bytes(param_hqc1.n, param_hqc1.l)) / 8;
    u_mem.store.forget(d.addr[4], 8 * words);
    u_mem.store.forget(d.addr[5], KeyBytes);
    u_mem.store.forget(d.addr[6], KeyBytes);
    u_key.cfg.beats.delete();
    entropy_mark = u_entropy.cfg.taken.size();
    post(ctx, desc_block(d), slot);
    wait_cpl(ctx, cpl, 600000);
    if (cpl.w0 == '1) return;
    check = sb_model_job(ctx, desc_block(d), param_block(param_hqc1), slot, StOk, "encaps");
    sb_image(check, d.addr[1], span_of(ek_bytes(param_hqc1.n)) / 8);
    sb_entropy_taken(check, entropy_mark, u_entropy.cfg.taken.size());
    sb_check(check, cpl);

    // ciphertext and key buffers in full, salt from the public draw after m
    if (!range_written(d.addr[4], ct_bytes(param_hqc1.n, param_hqc1.l)))
      fail("ciphertext not written in full");
    if (!range_written(d.addr[5], KeyBytes) || !range_written(d.addr[6], KeyBytes))
      fail("K shares not written in full");
    if ((u_mem.store.read8(d.addr[4] + (param_hqc1.n + 7) / 8 - 1) >> (param_hqc1.n % 8)) != 0)
      fail("u has bits at or above n");
    if (u_entropy.cfg.taken.size() >= entropy_mark + 31) begin
      for (int j = 0; j < DefaultSaltBytes; j++) begin
        logic [63:0] drawn;
        drawn = u_entropy.cfg.taken[entropy_mark + 29 + j / 8];
        if (u_mem.store.read8(d.addr[4] + (param_hqc1.n + 7) / 8 + param_hqc1.l / 8 + j)
            != drawn[8*(j%8)+:8])
          fail($sformatf("salt byte %0d is not byte %0d of entropy word %0d", j, j % 8, 29 + j / 8));
      end
    end else fail("encaps took too few entropy words");

    // the key port carries the same key after the memory writes
    for (int j = 0; j < 4; j++)
      key_mem[64*j+:64] = u_mem.store.read64(d.addr[5] + 8 * j) ^ u_mem.store.read64(d.addr[6] + 8 * j);
    if (u_key.cfg.beats.size() != 2) fail($sformatf("%0d key beats", u_key.cfg.beats.size()));
    else begin
      if ((u_key.cfg.beats[0].data ^ u_key.cfg.beats[1].data) != key_mem)
        fail("key port and K buffers recombine to different keys");
      if (u_key.cfg.beats[0].data == u_key.cfg.beats[1].data) fail("key port shares are equal");
      if (u_key.cfg.beats[0].ctx != ctx || u_key.cfg.beats[1].ctx != ctx) fail("key beat context");
      last_key_write = 0;
      foreach (u_mem.store.wbeats[i]) begin
        if (u_mem.store.wbeats[i].addr >= d.addr[5] && u_mem.store.wbeats[i].addr < d.addr[5] + 256)
          last_key_write = u_mem.store.wbeats[i].cycle;
      end
      if (u_key.cfg.beats[0].cycle <= last_key_write) fail("key port beat before the K writes");
    end
  endtask
