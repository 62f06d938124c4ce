  typedef struct {
    string name;
    dpk_tb_block_t desc;
  } desc_case_t;

  // post one descriptor, expect one completion with the code and no datapath traffic
  task automatic run_error_case(input int unsigned ctx, input dpk_tb_block_t desc,
                                input int unsigned status, input string name,
                                input bit untrusted = 1'b0);
    dpk_tb_cpl_t cpl;
    int unsigned slot;
    int unsigned mark;
    logic [31:0] data;
    mark = bus_mark();
    post(ctx, desc, slot);
    wait_cpl(ctx, cpl);
    // a descriptor lost to a bus error is reported with tag and opcode zero
    if (untrusted) expect_cpl(cpl, ctx, 0, status, 0, slot, name);
    else expect_cpl(cpl, ctx, desc[0][63:32], status, desc[0][7:0], slot, name);
    wait_cycles(10);
    check_shell_traffic(mark, name);
    reg_read(ctx_reg(ctx, CtxStatus), data);
    if (data[15:8] != 8'(status))
      fail($sformatf("%s: context STATUS last code %0d, expected %0d", name, data[15:8], status));
    if (data[0] || data[3]) fail($sformatf("%s: context STATUS 0x%08h after the job", name, data));
    reg_expect(ctx_reg(ctx, CtxIrq), 32'h1, 32'h1, {name, ": IRQ completion bit"});
    reg_read(ctx_reg(ctx, CtxCtrl), data);
    reg_expect(RegIrqStatus, 32'(data[2]) << ctx, 32'(1) << ctx, {name, ": IRQ_STATUS bit"});
    if (irq !== data[2]) fail($sformatf("%s: irq_o %b with IRQ_EN %b", name, irq, data[2]));
    reg_write(ctx_reg(ctx, CtxIrq), 32'h1);
    reg_expect(ctx_reg(ctx, CtxIrq), 32'h0, 32'h1, {name, ": IRQ after clear"});
    reg_expect(ctx_reg(ctx, CtxCtrl), 32'h1, 32'h3, {name, ": context still enabled"});
    wait_cycles(2);
    if (irq !== 1'b0) fail($sformatf("%s: irq_o high after the clear", name));
  endtask

  task automatic test_desc_err();
    desc_case_t cases[$];
    logic [7:0] bad_opcodes[3] = '{8'd0, 8'd4, 8'hFF};
    int unsigned head_bits[3] = '{16, 23, 31};
    int unsigned reserved_words[3] = '{9, 11, 15};
    dpk_tb_desc_t base;
    dpk_tb_block_t block;
    int unsigned ctx;
    ctx = 5;
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 32, 64, 1'b1, 1'b1);

    base = job_desc(ctx, OpKeygen, 32'hD000_0000);
    block = desc_block(base);

    // opcode
    foreach (bad_opcodes[i]) begin
      dpk_tb_block_t b;
      b = block;
      b[0][7:0] = bad_opcodes[i];
      cases.push_back('{$sformatf("opcode %0d", b[0][7:0]), b});
    end

    // flags
    begin
      dpk_tb_block_t b;
      b = block;
      b[0][9:8] = 2'd3;
      cases.push_back('{"lanes 3", b});
      for (int bit_index = 6; bit_index < 8; bit_index++) begin
        b = block;
        b[0][8+bit_index] = 1'b1;
        cases.push_back('{$sformatf("flag bit %0d", bit_index), b});
      end
      // KA_CTRL is clear after reset, so SUPPLIED is refused on every context
      b = block;
      b[0][8+DescSuppliedBit] = 1'b1;
      cases.push_back('{"keygen with SUPPLIED, KA_CTRL clear", b});
      foreach (head_bits[i]) begin
        b = block;
        b[0][head_bits[i]] = 1'b1;
        cases.push_back('{$sformatf("head word bit %0d", head_bits[i]), b});
      end
      b = block;
      b[0][8+FlagKeyMem] = 1'b1;
      cases.push_back('{"keygen with key to memory", b});
      b = block;
      b[0][8+FlagKeyPort] = 1'b1;
      cases.push_back('{"keygen with key to key port", b});
    end

    // addresses, used by the opcode or not
    for (int word = 1; word <= 8; word++) begin
      dpk_tb_block_t b;
      b = block;
      b[word] = b[word] + 4;
      cases.push_back('{$sformatf("word %0d misaligned by 4", word), b});
      b = block;
      b[word] = b[word] + 1;
      cases.push_back('{$sformatf("word %0d misaligned by 1", word), b});
      b = block;
      b[word][32+word] = 1'b1;
      cases.push_back('{$sformatf("word %0d upper half", word), b});
    end

    // reserved words
    foreach (reserved_words[i]) begin
      dpk_tb_block_t b;
      b = block;
      b[reserved_words[i]] = 64'h1 << (i * 7);
      cases.push_back('{$sformatf("reserved word %0d", reserved_words[i]), b});
    end

    // encapsulation and decapsulation
    for (int unsigned opcode = OpEncaps; opcode <= OpDecaps; opcode++) begin
      dpk_tb_desc_t d;
      dpk_tb_block_t b;
      d = job_desc(ctx, opcode, 32'hD100_0000 + opcode);
      d.flags = 0;
      cases.push_back('{$sformatf("opcode %0d without a key flag", opcode), desc_block(d)});
      d = job_desc(ctx, opcode, 32'hD200_0000 + opcode);
      b = desc_block(d);
      b[5] = b[5] + 2;
      cases.push_back('{$sformatf("opcode %0d ciphertext misaligned", opcode), b});
      b = desc_block(d);
      b[6][63] = 1'b1;
      cases.push_back('{$sformatf("opcode %0d key share 0 upper half", opcode), b});
      b = desc_block(d);
      b[7] = b[7] + 6;
      cases.push_back('{$sformatf("opcode %0d key share 1 misaligned", opcode), b});
      b = desc_block(d);
      b[0][8+FlagKeyMem] = 1'b0;
      b[0][8+FlagKeyPort] = 1'b1;
      b[0][9:8] = 2'd3;
      cases.push_back('{$sformatf("opcode %0d lanes 3 with key port", opcode), b});
      b = desc_block(d);
      b[0][8+DescSuppliedBit] = 1'b1;
      cases.push_back('{$sformatf("opcode %0d with SUPPLIED, KA_CTRL clear", opcode), b});
      b = desc_block(d);
      b[8] = b[7] + 2;
      cases.push_back('{$sformatf("opcode %0d w8 misaligned", opcode), b});
    end

    foreach (cases[i]) begin
      cases[i].desc[0][63:32] = 32'hDE00_0000 + i;
      run_error_case(ctx, cases[i].desc, StDesc, cases[i].name);
    end
  endtask

  typedef struct {
    string name;
    dpk_tb_param_t p;
    bit hiding;
    int unsigned word;
    logic [63:0] xor_bits;
  } param_case_t;

  task automatic test_param_err();
    param_case_t cases[$];
    param_case_t c;
    int unsigned reserved_word[12] = '{0, 1, 1, 2, 2, 2, 3, 3, 12, 12, 13, 13};
    int unsigned reserved_bit[12] = '{48, 24, 56, 47, 52, 63, 45, 63, 50, 63, 54, 61};
    int unsigned ctx;
    ctx = 2;
    load_cases();
    ctx_open(ctx, 64, 64);

    c.hiding = 1'b0;
    c.word = 0;
    c.xor_bits = '0;

    // limits on n and the barrett pair
    c.p = param_hqc1;
    c.p.n = 63;
    set_barrett(c.p);
    c.name = "n below 64";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.n_mu = param_hqc1.n_mu + 1;
    c.p.threshold = c.p.n_mu * c.p.n;
    c.name = "n_mu too large";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.n_mu = param_hqc1.n_mu - 1;
    c.p.threshold = c.p.n_mu * c.p.n;
    c.name = "n_mu too small";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.threshold = param_hqc1.threshold - 1;
    c.name = "threshold off by one";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.threshold = param_hqc1.threshold + param_hqc1.n;
    c.name = "threshold of the next multiple";
    cases.push_back(c);

    // weights
    c.p = param_hqc1;
    c.p.omega = 0;
    c.name = "omega 0";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.omega = 225;
    c.name = "omega 225";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.omega_r = 0;
    c.name = "omega_r 0";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.omega_r = 171;
    c.name = "omega_r 171";
    cases.push_back(c);

    // truncation and code sizes
    c.p = param_hqc1;
    c.p.l = 0;
    c.name = "l 0";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.n = 17600;
    set_barrett(c.p);
    c.name = "l above n";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.l = param_hqc1.l - 1;
    c.name = "l not n1*128*dup";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.n1 = 130;
    c.p.k = 100;
    c.name = "n1 above 128";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.delta = 0;
    c.p.n1 = 16;
    c.p.l = 16 * 128 * 3;
    c.name = "delta 0";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.delta = 33;
    c.p.n1 = 82;
    c.p.l = 82 * 128;
    c.p.rm_dup = 1;
    c.name = "delta 33";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.k = 17;
    c.name = "n1 - k != 2*delta";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.k = 0;
    c.p.n1 = 30;
    c.p.l = 30 * 128 * 3;
    c.name = "k 0";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.k = 33;
    c.p.n1 = 63;
    c.p.l = 63 * 128 * 2;
    c.p.rm_dup = 2;
    c.name = "k 33";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.rm_dup = 0;
    c.p.l = 0;
    c.name = "rm_dup 0";
    cases.push_back(c);

    // field and generator
    c.p = param_hqc1;
    c.p.field_poly = 'h1C;
    c.name = "field polynomial bit 0 clear";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.gen_poly[7:0] = 8'h00;
    c.name = "g_0 zero";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.gen_poly[8*30+:8] = 8'h01;
    c.name = "generator byte 2*delta set";
    cases.push_back(c);
    c.p = param_hqc1;
    c.p.gen_poly[8*63+:8] = 8'h80;
    c.name = "generator byte 63 set";
    cases.push_back(c);

    // reserved fields
    c.p = param_hqc1;
    foreach (reserved_word[i]) begin
      c.word = reserved_word[i];
      c.xor_bits = 64'(1) << reserved_bit[i];
      c.name = $sformatf("reserved bit %0d of word %0d", reserved_bit[i], c.word);
      cases.push_back(c);
    end
    c.word = 0;
    c.xor_bits = '0;

    // sigma longer than 32 bytes, with room for it in dk
    c.p = param_hqc1;
    c.p.sigma_bytes = 33;
    c.p.layout[2] = {16'(2 * DefaultSeedBytes + 33), 16'(DefaultSeedBytes + 33),
                     16'(DefaultSeedBytes), 16'd0};
    c.name = "sigma_bytes 33";
    cases.push_back(c);

    // hiding with m below 16
    c.p = param_small;
    c.hiding = 1'b1;
    c.name = "hiding with m = 15";
    cases.push_back(c);

    foreach (cases[i]) begin
      dpk_tb_desc_t d;
      dpk_tb_block_t pb;
      int unsigned slot;
      slot = i % 32;
      pb = param_block(cases[i].p);
      pb[cases[i].word] = pb[cases[i].word] ^ cases[i].xor_bits;
      u_mem.store.write_block(region(ctx) + OffParam + 128 * slot, pb);
      d = job_desc(ctx, OpKeygen, 32'hAA00_0000 + i, slot);
      d.flags = desc_flags(0, cases[i].hiding, 1'b0, 1'b0);
      run_error_case(ctx, desc_block(d), StParam, cases[i].name);
    end
  endtask

  // buffers just outside the window at either end
  task automatic test_window();
    int unsigned ctx;
    longint unsigned base;
    longint unsigned win_end;
    int unsigned n;
    int unsigned count;
    ctx = 7;
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 64, 64);
    base = region(ctx);
    win_end = base + RegionBytes;
    n = param_hqc1.n;
    count = 0;

    // parameter block
    begin
      dpk_tb_desc_t d;
      d = job_desc(ctx, OpKeygen, 32'hB000_0000);
      d.addr[0] = base - 128;
      u_mem.store.write_block(d.addr[0], param_block(param_hqc1));
      run_error_case(ctx, desc_block(d), StWindow, "parameter block below the window");
      if (bursts_touching(0, base - 128, base) != 0) fail("parameter block outside window was read");
      d.addr[0] = win_end - 64;
      d.tag++;
      run_error_case(ctx, desc_block(d), StWindow, "parameter block across the window end");
      if (bursts_touching(0, win_end - 64, win_end + 64) != 0)
        fail("parameter block across the window end was read");
    end

    // buffers of each operation
    for (int unsigned opcode = OpKeygen; opcode <= OpDecaps; opcode++) begin
      int unsigned words[$];
      int unsigned lengths[$];
      case (opcode)
        OpKeygen: begin
          words = '{2, 3, 4};
          lengths = '{span_of(ek_bytes(n)), DkBytes, DkBytes};
        end
        OpEncaps: begin
          words = '{2, 5, 6, 7};
          lengths = '{span_of(ek_bytes(n)), span_of(ct_bytes(n, param_hqc1.l)), KeyBytes, KeyBytes};
        end
        default: begin
          words = '{2, 3, 4, 5, 6, 7};
          lengths = '{span_of(ek_bytes(n)), DkBytes, DkBytes, span_of(ct_bytes(n, param_hqc1.l)),
                      KeyBytes, KeyBytes};
        end
      endcase
      foreach (words[j]) begin
        dpk_tb_desc_t d;
        d = job_desc(ctx, opcode, 32'hB100_0000 + 16 * opcode + count);
        d.addr[words[j]-1] = win_end - lengths[j] + 8;
        count++;
        run_error_case(ctx, desc_block(d), StWindow,
                       $sformatf("opcode %0d word %0d across the window end", opcode, words[j]));
        d = job_desc(ctx, opcode, 32'hB100_0000 + 16 * opcode + count);
        d.addr[words[j]-1] = base - 8;
        count++;
        run_error_case(ctx, desc_block(d), StWindow,
                       $sformatf("opcode %0d word %0d below the window", opcode, words[j]));
      end
    end
    window_wrap_cases();
  endtask

  // a window at the top of the address space, where addr + bytes would wrap in 32 bits
  task automatic window_wrap_cases();
    int unsigned ctx;
    int unsigned slot;
    longint unsigned top;
    dpk_tb_desc_t d;
    dpk_tb_cpl_t cpl;
    ctx = 12;
    top = 64'hFFFF_0000;
    fw_desc_base[ctx] = top;
    fw_cpl_base[ctx] = top + OffCpl;
    fw_desc_size[ctx] = 8;
    fw_cpl_size[ctx] = 8;
    fw_desc_tail[ctx] = 0;
    fw_cpl_head[ctx] = 0;
    reg_write(ctx_reg(ctx, CtxDescBase), 32'(top));
    reg_write(ctx_reg(ctx, CtxDescSize), 8);
    reg_write(ctx_reg(ctx, CtxCplBase), 32'(top + OffCpl));
    reg_write(ctx_reg(ctx, CtxCplSize), 8);
    reg_write(ctx_reg(ctx, CtxWinBase), 32'(top));
    reg_write(ctx_reg(ctx, CtxWinEnd), 32'hFFFF_FFF8);
    reg_write(ctx_reg(ctx, CtxCtrl), 32'h1);
    u_mem.store.write_block(top + OffParam, param_block(param_hqc1));

    d = job_desc(ctx, OpKeygen, 32'hB200_0001);
    d.addr[0] = top + OffParam;
    d.addr[1] = top + OffEk;
    d.addr[2] = 64'hFFFF_FFF0;
    d.addr[3] = top + OffDk1;
    post(ctx, desc_block(d), slot);
    wait_cpl(ctx, cpl);
    expect_cpl(cpl, ctx, d.tag, StWindow, OpKeygen, slot, "dk share 0 wrapping past 2^32");

    d.tag++;
    d.addr[0] = 64'hFFFF_FFC0;
    d.addr[2] = top + OffDk0;
    post(ctx, desc_block(d), slot);
    wait_cpl(ctx, cpl);
    expect_cpl(cpl, ctx, d.tag, StWindow, OpKeygen, slot, "parameter block wrapping past 2^32");
  endtask

  // ring slots outside the window disable the context without a fetch
  task automatic test_ring_fault();
    int unsigned slot;
    int unsigned mark;
    logic [31:0] data;
    load_cases();

    for (int unsigned i = 0; i < 2; i++) begin
      int unsigned ctx;
      ctx = 8 + i;
      put_param(ctx, 0, param_hqc1);
      ctx_open(ctx, 8, 8, 1'b1, 1'b1);
      if (i == 0) reg_write(ctx_reg(ctx, CtxWinBase), 32'(region(ctx) + 128));
      else reg_write(ctx_reg(ctx, CtxWinEnd), 32'(region(ctx) + OffCpl + 8));
      mark = bus_mark();
      post(ctx, quick_desc(ctx, 32'hF000_0000 + ctx), slot);
      reg_poll(ctx_reg(ctx, CtxStatus), 32'h8, 32'h8, 4000, "ring fault status");
      reg_expect(ctx_reg(ctx, CtxCtrl), 32'h0, 32'h1, "context disabled by the ring fault");
      reg_expect(ctx_reg(ctx, CtxIrq), 32'h2, 32'h2, "IRQ ring fault bit");
      reg_expect(ctx_reg(ctx, CtxDescHead), 32'h0, '1, "no descriptor fetched");
      reg_expect(RegIrqStatus, 32'(1) << ctx, 32'(1) << ctx, "IRQ_STATUS context bit");
      if (irq !== 1'b1) fail("irq_o low with a ring fault pending and IRQ_EN set");
      expect_quiet(ctx, 200, "ring fault");
      if (bus_mark() != mark) fail("ring fault caused memory traffic");
      reg_write(ctx_reg(ctx, CtxIrq), 32'h2);
      reg_expect(ctx_reg(ctx, CtxIrq), 32'h0, 32'h2, "IRQ ring fault bit after clear");
      wait_cycles(4);
      if (irq !== 1'b0) fail("irq_o high after the ring fault was cleared");
    end

    // an error response to the record write is a ring fault as well
    begin
      int unsigned ctx;
      ctx = 11;
      ctx_open(ctx, 8, 8, 1'b1, 1'b1);
      u_mem.cfg.err_lo = fw_cpl_base[ctx];
      u_mem.cfg.err_hi = fw_cpl_base[ctx] + 16;
      post(ctx, quick_desc(ctx, 32'hF000_0000 + ctx), slot);
      reg_poll(ctx_reg(ctx, CtxStatus), 32'h8, 32'h8, 4000, "ring fault on the record write");
      reg_expect(ctx_reg(ctx, CtxCtrl), 32'h0, 32'h1, "context disabled by the record fault");
      reg_expect(ctx_reg(ctx, CtxIrq), 32'h2, 32'h3, "IRQ fault bit without done");
      reg_expect(ctx_reg(ctx, CtxCplTail), 32'h0, '1, "CPL_TAIL after the record fault");
      reg_expect(ctx_reg(ctx, CtxStatus), 32'h0, 32'hFF00, "last status after the record fault");
      reg_write(ctx_reg(ctx, CtxIrq), 32'h2);
      u_mem.cfg.err_hi = 0;
    end

    // an empty window holds no ring slot
    begin
      int unsigned ctx;
      ctx = 13;
      ctx_open(ctx, 8, 8);
      reg_write(ctx_reg(ctx, CtxWinEnd), 32'(region(ctx)));
      post(ctx, quick_desc(ctx, 32'hF000_0000 + ctx), slot);
      reg_poll(ctx_reg(ctx, CtxStatus), 32'h8, 32'h8, 4000, "ring fault with an empty window");
      reg_write(ctx_reg(ctx, CtxIrq), 32'h2);
    end

    // another context still runs
    ctx_open(10, 8, 8);
    run_error_case(10, quick_desc(10, 32'hF100_0000), StDesc, "job after ring faults");
  endtask

  // bus errors on the descriptor and on the parameter block
  task automatic test_bus_err();
    int unsigned ctx;
    dpk_tb_desc_t d;
    ctx = 9;
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 16, 16);
    u_mem.cfg.backpressure(60);

    for (int unsigned i = 0; i < 2; i++) begin
      u_mem.cfg.err_resp = (i == 0) ? RespSlvErr : RespDecErr;

      // descriptor slot
      u_mem.cfg.err_lo = fw_desc_base[ctx] + 128 * fw_desc_tail[ctx] + 64;
      u_mem.cfg.err_hi = u_mem.cfg.err_lo + 8;
      d = job_desc(ctx, OpKeygen, 32'hC000_0000 + i);
      run_error_case(ctx, desc_block(d), StBus, $sformatf("descriptor fetch resp %b",
                     u_mem.cfg.err_resp), 1'b1);

      // parameter block
      u_mem.cfg.err_lo = region(ctx) + OffParam + 120;
      u_mem.cfg.err_hi = u_mem.cfg.err_lo + 8;
      d = job_desc(ctx, OpKeygen, 32'hC100_0000 + i);
      run_error_case(ctx, desc_block(d), StBus, $sformatf("parameter fetch resp %b",
                     u_mem.cfg.err_resp));
    end

    // the context still works after the errors
    u_mem.cfg.err_hi = 0;
    run_error_case(ctx, quick_desc(ctx, 32'hC200_0000), StDesc, "job after bus errors");
  endtask
