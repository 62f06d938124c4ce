  // byte layout fields, encoded into parameter words w12 to w15
  typedef struct {
    logic [15:0] order_h;
    logic [15:0] order_g;
    logic [15:0] order_j;
    bit first_i;
    bit first_xof;
    int unsigned seed_bytes;
    int unsigned salt_bytes;
    int unsigned off_seed_ek;
    int unsigned off_s;
    int unsigned ek_bytes;
    int unsigned off_seed_dk;
    int unsigned off_sigma;
    int unsigned off_seed_kem;
    int unsigned dk_bytes;
    int unsigned off_u;
    int unsigned off_v;
    int unsigned off_salt;
    int unsigned ct_bytes;
  } layout_t;

  function automatic layout_t layout_default(input int unsigned n, input int unsigned l);
    layout_t y;
    y.order_h = 16'h0008;
    y.order_g = 16'h0088;
    y.order_j = 16'h4688;
    y.first_i = 1'b0;
    y.first_xof = 1'b0;
    y.seed_bytes = DefaultSeedBytes;
    y.salt_bytes = DefaultSaltBytes;
    y.off_seed_ek = 0;
    y.off_s = DefaultSeedBytes;
    y.ek_bytes = ek_bytes(n);
    y.off_seed_dk = 0;
    y.off_sigma = DefaultSeedBytes;
    y.off_seed_kem = 2 * DefaultSeedBytes;
    y.dk_bytes = DkBytes;
    y.off_u = 0;
    y.off_v = (n + 7) / 8;
    y.off_salt = (n + 7) / 8 + l / 8;
    y.ct_bytes = ct_bytes(n, l);
    return y;
  endfunction

  function automatic logic [3:0][63:0] layout_words(input layout_t y);
    logic [3:0][63:0] w;
    w[0] = {14'd0, y.first_xof, y.first_i, y.order_j, y.order_g, y.order_h};
    w[1] = {3'd0, 5'(y.salt_bytes), 2'd0, 6'(y.seed_bytes), 16'(y.ek_bytes), 16'(y.off_s),
            16'(y.off_seed_ek)};
    w[2] = {16'(y.dk_bytes), 16'(y.off_seed_kem), 16'(y.off_sigma), 16'(y.off_seed_dk)};
    w[3] = {16'(y.ct_bytes), 16'(y.off_salt), 16'(y.off_v), 16'(y.off_u)};
    return w;
  endfunction

  typedef struct {
    string name;
    logic [3:0][63:0] words;
    int unsigned opcode;
  } layout_case_t;

  // PARAM on every layout rule, at the limit's near side: no datapath traffic, no entropy, a record
  task automatic test_param_layout();
    layout_case_t cases[$];
    layout_t base;
    layout_t y;
    logic [3:0][63:0] w;
    int unsigned s;
    int unsigned v;
    int unsigned ctx;
    int unsigned reserved_word[6] = '{0, 0, 1, 1, 1, 1};
    int unsigned reserved_bit[6] = '{50, 63, 54, 55, 61, 63};
    ctx = 10;
    load_cases();
    ctx_open(ctx, 64, 64);
    s = (param_hqc1.n + 7) / 8;
    v = param_hqc1.l / 8;
    base = layout_default(param_hqc1.n, param_hqc1.l);
    if (layout_words(base) != param_hqc1.layout)
      fail("default layout of the testbench differs from the parameter set's");

    // a field one byte past the end of its buffer
    y = base;
    y.ek_bytes = 32 + s - 1;
    cases.push_back('{"s one byte past ek", layout_words(y), OpKeygen});
    y = base;
    y.off_s = 0;
    y.off_seed_ek = s;
    y.ek_bytes = s + 31;
    cases.push_back('{"seed_ek one byte past ek", layout_words(y), OpKeygen});
    y = base;
    y.dk_bytes = 95;
    cases.push_back('{"seed_KEM one byte past dk", layout_words(y), OpKeygen});
    y = base;
    y.off_sigma = 0;
    y.off_seed_kem = 32;
    y.off_seed_dk = 65;
    cases.push_back('{"seed_dk one byte past dk", layout_words(y), OpKeygen});
    y = base;
    y.ct_bytes = base.ct_bytes - 1;
    cases.push_back('{"salt one byte past the ciphertext", layout_words(y), OpKeygen});
    y = base;
    y.off_v = 0;
    y.off_salt = v;
    y.off_u = v + 16;
    y.ct_bytes = v + 16 + s - 1;
    cases.push_back('{"u one byte past the ciphertext", layout_words(y), OpEncaps});
    y = base;
    y.off_salt = s;
    y.off_v = s + 16;
    y.ct_bytes = s + 16 + v - 1;
    cases.push_back('{"v one byte past the ciphertext", layout_words(y), OpDecaps});

    // offsets whose end wraps in 16 bits
    y = base;
    y.off_seed_ek = 65535;
    y.ek_bytes = 65535;
    y.off_s = 32;
    cases.push_back('{"seed_ek at offset 65535", layout_words(y), OpKeygen});
    y = base;
    y.off_u = 65535;
    cases.push_back('{"u at offset 65535", layout_words(y), OpKeygen});

    // two fields sharing one byte
    y = base;
    y.off_s = 31;
    cases.push_back('{"s overlapping seed_ek", layout_words(y), OpKeygen});
    y = base;
    y.off_sigma = 31;
    cases.push_back('{"sigma overlapping seed_dk", layout_words(y), OpKeygen});
    y = base;
    y.off_seed_kem = 63;
    cases.push_back('{"seed_KEM overlapping sigma", layout_words(y), OpKeygen});
    y = base;
    y.off_v = s - 1;
    cases.push_back('{"v overlapping u", layout_words(y), OpKeygen});
    y = base;
    y.off_salt = s + v - 1;
    cases.push_back('{"salt overlapping v", layout_words(y), OpEncaps});

    // the ciphertext RAM holds 16,384 bytes
    y = base;
    y.ct_bytes = 16385;
    y.off_salt = 16385 - 16;
    cases.push_back('{"ciphertext of 16,385 bytes, keygen", layout_words(y), OpKeygen});
    cases.push_back('{"ciphertext of 16,385 bytes, encaps", layout_words(y), OpEncaps});
    cases.push_back('{"ciphertext of 16,385 bytes, decaps", layout_words(y), OpDecaps});

    // seed and salt lengths, with the fields 64 bytes apart
    foreach (reserved_word[i]) begin
      w = layout_words(base);
      w[reserved_word[i]][reserved_bit[i]] = 1'b1;
      cases.push_back('{$sformatf("reserved bit %0d of w%0d", reserved_bit[i], 12 + reserved_word[i]),
                        w, OpKeygen});
    end
    y = base;
    y.off_s = 64;
    y.ek_bytes = 64 + s;
    y.off_sigma = 64;
    y.off_seed_kem = 128;
    y.dk_bytes = 192;
    y.off_salt = s + v + 8;
    y.ct_bytes = s + v + 40;
    y.seed_bytes = 0;
    cases.push_back('{"seed_bytes 0", layout_words(y), OpKeygen});
    y.seed_bytes = 33;
    cases.push_back('{"seed_bytes 33", layout_words(y), OpKeygen});
    y.seed_bytes = 32;
    y.salt_bytes = 0;
    cases.push_back('{"salt_bytes 0", layout_words(y), OpKeygen});
    y.salt_bytes = 17;
    cases.push_back('{"salt_bytes 17", layout_words(y), OpKeygen});

    // orders that are not a permutation or use an unused position
    y = base;
    y.order_h = 16'h0000;
    cases.push_back('{"H order (seed_ek, seed_ek)", layout_words(y), OpKeygen});
    y.order_h = 16'h0010;
    cases.push_back('{"H order with code 2", layout_words(y), OpKeygen});
    y.order_h = 16'h0048;
    cases.push_back('{"H order with unused position 2 nonzero", layout_words(y), OpKeygen});
    y = base;
    y.order_g = 16'h0008;
    cases.push_back('{"G order (H(ek), m, H(ek))", layout_words(y), OpKeygen});
    y.order_g = 16'h00C8;
    cases.push_back('{"G order with code 3", layout_words(y), OpKeygen});
    y.order_g = 16'h0288;
    cases.push_back('{"G order with unused position 3 nonzero", layout_words(y), OpKeygen});
    y = base;
    y.order_j = 16'h4488;
    cases.push_back('{"J order (H(ek), sigma, u, u, salt)", layout_words(y), OpKeygen});
    y.order_j = 16'h7688;
    cases.push_back('{"J order with code 7", layout_words(y), OpKeygen});

    foreach (cases[i]) begin
      dpk_tb_param_t p;
      dpk_tb_desc_t d;
      int unsigned slot;
      int unsigned entropy_mark;
      slot = i % 32;
      p = param_hqc1;
      p.layout = cases[i].words;
      u_mem.store.write_block(region(ctx) + OffParam + 128 * slot, param_block(p));
      d = job_desc(ctx, cases[i].opcode, 32'hCA00_0000 + i, slot);
      entropy_mark = u_entropy.cfg.taken.size();
      run_error_case(ctx, desc_block(d), StParam, cases[i].name);
      if (u_entropy.cfg.taken.size() != entropy_mark)
        fail($sformatf("%s: %0d entropy words taken", cases[i].name,
                       u_entropy.cfg.taken.size() - entropy_mark));
    end
    $display("%0d layout PARAM cases", cases.size());
    param_layout_controls();
    window_layout_cases();
  endtask

  // the near side of the limits passes admission and the keygen runs
  task automatic param_layout_controls();
    layout_t base;
    layout_t y;
    int unsigned ctx;
    int unsigned s;
    int unsigned v;
    layout_t controls[$];
    string names[$];
    ctx = 11;
    ctx_open(ctx, 8, 8);
    s = (param_small.n + 7) / 8;
    v = param_small.l / 8;
    base = layout_default(param_small.n, param_small.l);
    y = base;
    y.ct_bytes = 16384;
    y.off_salt = 16384 - 16;
    controls.push_back(y);
    names.push_back("ciphertext of 16,384 bytes");
    y = base;
    y.order_g = 16'h8011;
    y.order_j = 16'h8000 | 16'o01234;
    y.order_h = 16'h8000;
    y.order_h[2:0] = 3'd1;
    controls.push_back(y);
    names.push_back("permuted orders, domain bytes first");
    foreach (controls[i]) begin
      dpk_tb_param_t p;
      dpk_tb_cpl_t cpl;
      int unsigned slot;
      int unsigned entropy_mark;
      p = param_small;
      p.layout = layout_words(controls[i]);
      u_mem.store.write_block(region(ctx) + OffParam + 128 * i, param_block(p));
      entropy_mark = u_entropy.cfg.taken.size();
      post(ctx, desc_block(job_desc(ctx, OpKeygen, 32'hCB00_0000 + i, i)), slot);
      wait_cpl(ctx, cpl, 200000);
      expect_cpl(cpl, ctx, 32'hCB00_0000 + i, StOk, OpKeygen, slot, names[i]);
      if (u_entropy.cfg.taken.size() < entropy_mark + PrngSeedWords + 16)
        fail($sformatf("%s: keygen took %0d entropy words", names[i],
                       u_entropy.cfg.taken.size() - entropy_mark));
    end
  endtask

  // windows sized from the layout: dk of 201 bytes checked as 208, ek grown by 8 bytes
  task automatic window_layout_cases();
    layout_t y;
    dpk_tb_param_t p;
    dpk_tb_desc_t d;
    dpk_tb_cpl_t cpl;
    longint unsigned win_end;
    int unsigned ctx;
    int unsigned slot;
    ctx = 12;
    ctx_open(ctx, 8, 8);
    win_end = region(ctx) + RegionBytes;
    p = param_small;
    y = layout_default(param_small.n, param_small.l);
    y.dk_bytes = 201;
    y.ek_bytes = ek_bytes(param_small.n) + 8;
    p.layout = layout_words(y);
    u_mem.store.write_block(region(ctx) + OffParam, param_block(p));

    d = job_desc(ctx, OpKeygen, 32'hCC00_0001);
    d.addr[3] = win_end - 200;
    run_error_case(ctx, desc_block(d), StWindow, "dk of 201 bytes 200 bytes before the window end");
    d = job_desc(ctx, OpKeygen, 32'hCC00_0002);
    d.addr[1] = win_end - span_of(ek_bytes(param_small.n));
    run_error_case(ctx, desc_block(d), StWindow, "ek grown by 8 bytes at the default extent");

    d = job_desc(ctx, OpKeygen, 32'hCC00_0003);
    d.addr[3] = win_end - 208;
    d.addr[1] = win_end - 1024 - span_of(y.ek_bytes);
    post(ctx, desc_block(d), slot);
    wait_cpl(ctx, cpl, 200000);
    expect_cpl(cpl, ctx, 32'hCC00_0003, StOk, OpKeygen, slot, "buffers of the layout's size at the window end");
  endtask
