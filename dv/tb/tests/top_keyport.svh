  // post one job on the slot buffers, the doorbell left to the caller
  task automatic post_slot_job(input int unsigned ctx, input int unsigned opcode,
                               input int unsigned slot, input int unsigned kg,
                               input int unsigned enc, input int unsigned flags,
                               input int unsigned tag, input int unsigned status,
                               input bit ring = 1'b1);
    ctx_job_t job;
    dpk_tb_desc_t d;
    d = slot_desc(ctx, opcode, slot, kg, enc, flags, tag);
    job.ctx = ctx;
    job.opcode = opcode;
    job.flags = flags;
    job.tag = tag;
    job.status = status;
    job.desc = desc_block(d);
    job.param = param_block(param_small);
    job.done = 1'b0;
    post(ctx, job.desc, job.desc_index, ring);
    cjobs.push_back(job);
  endtask

  // record, key delivery and results of a posted job. The secret RAMs are not read here,
  // because a job of another context may already run.
  task automatic finish_job(input int unsigned i, input string what,
                            input bit check_key = 1'b1);
    int index;
    int unsigned k;
    int unsigned ctx;
    longint unsigned start;
    longint unsigned addr;
    logic [31:0] data;
    sb_job_t check;
    ctx = cjobs[i].ctx;
    start = cycle;
    forever begin
      reg_read(ctx_reg(ctx, CtxCplTail), data);
      if (data[15:0] != 16'(fw_cpl_head[ctx])) break;
      if (cycle - start > 400000) begin
        fail($sformatf("%s: no record within 400000 cycles", what));
        report_progress(ctx, bus_mark(), u_entropy.cfg.taken.size());
        return;
      end
      wait_cycles(8);
    end
    addr = fw_cpl_base[ctx] + 16 * fw_cpl_head[ctx];
    cjobs[i].cpl = cpl_decode(u_mem.store.read64(addr), u_mem.store.read64(addr + 8));
    fw_cpl_head[ctx] = (fw_cpl_head[ctx] + 1) % fw_cpl_size[ctx];
    reg_write(ctx_reg(ctx, CtxCplHead), fw_cpl_head[ctx]);
    cjobs[i].done = 1'b1;
    k = 0;
    for (int unsigned j = 0; j < i; j++) if (cjobs[j].ctx == ctx) k++;
    index = find_admission(ctx, k);
    check = ctx_check_job(cjobs[i], index, what);
    sb_check(check, cjobs[i].cpl);
`ifndef DPK_MODEL
    fail("the key port tests compare every job with the reference model, which this build lacks");
`endif
    if (index < 0) begin
      fail($sformatf("%s: no descriptor fetch seen", what));
      return;
    end
    if (check_key) check_job_key(cjobs[i], index, what);
  endtask

  // the key of a finished job as delivered, from the key port or else the K buffers
  function automatic logic [255:0] delivered_key(input ctx_job_t job);
    logic [255:0] key;
    if (job.flags[FlagKeyMem]) begin
      for (int j = 0; j < 4; j++)
        key[64*j+:64] = u_mem.store.read64(job.desc[6] + 8 * j) ^ u_mem.store.read64(
            job.desc[7] + 8 * j);
      return key;
    end
    foreach (u_key.cfg.keys[i]) begin
      if (u_key.cfg.keys[i].ctx == job.ctx && u_key.cfg.keys[i].cycle > 0)
        key = u_key.cfg.keys[i].share0 ^ u_key.cfg.keys[i].share1;
    end
    return key;
  endfunction

  // the last write beat into a job's K buffers, on the memory model's cycle count
  function automatic longint unsigned last_key_write(input ctx_job_t job);
    longint unsigned last;
    last = 0;
    foreach (u_mem.store.wbeats[i]) begin
      if ((u_mem.store.wbeats[i].addr >= job.desc[6] && u_mem.store.wbeats[i].addr < job.desc[6] + 32)
          || (u_mem.store.wbeats[i].addr >= job.desc[7] && u_mem.store.wbeats[i].addr < job.desc[7] + 32))
        last = u_mem.store.wbeats[i].cycle;
    end
    return last;
  endfunction

  // both delivery modes, back-to-back jobs of two contexts, a random and a stalled consumer
  task automatic test_keyport();
    int unsigned a;
    int unsigned b;
    int unsigned mark;
    logic [255:0] key_enc[2];
    logic [255:0] key_dec[2];
    logic [31:0] data;
    cycle_budget = 1500000;
    load_cases();
    fair_reset();
    admission_watch = 1'b1;
    a = $urandom_range(NumCtx - 1);
    b = (a + $urandom_range(NumCtx - 1, 1)) % NumCtx;
    u_mem.cfg.backpressure(80);
    u_entropy.cfg.valid_pct = 80;
    u_key.cfg.ready_pct = $urandom_range(90, 20);
    u_key.cfg.stall_pct = 10;
    u_key.cfg.stall_max = 100;
    $display("keyport: contexts %0d and %0d, consumer ready %0d%%", a, b, u_key.cfg.ready_pct);
    for (int unsigned i = 0; i < 2; i++) begin
      int unsigned c;
      c = i == 0 ? a : b;
      put_param(c, 0, param_small);
      ctx_open(c, 8, 8);
      post_slot_job(c, OpKeygen, 0, 0, 0, 0, 32'hCB00_0000 + (c << 8), StOk);
      finish_job(cjobs.size() - 1, $sformatf("keygen on context %0d", c));
    end

    // two encapsulations back to back, key port only and both
    post_slot_job(a, OpEncaps, 1, 0, 0, desc_flags(0, 1'b0, 1'b0, 1'b1), 32'hCB01_0000, StOk,
                  1'b0);
    post_slot_job(b, OpEncaps, 1, 0, 0, desc_flags(1, 1'b0, 1'b1, 1'b1), 32'hCB01_0001, StOk,
                  1'b0);
    doorbell(a);
    doorbell(b);
    finish_job(2, "encapsulation to the key port");
    finish_job(3, "encapsulation to memory and the key port");
    key_enc[0] = delivered_key(cjobs[2]);
    key_enc[1] = delivered_key(cjobs[3]);
    foreach (u_key.cfg.beats[i]) begin
      if (u_key.cfg.beats[i].ctx == b && u_key.cfg.beats[i].cycle <= last_key_write(cjobs[3]))
        fail("key port beat before the K buffer writes");
    end
    if (last_key_write(cjobs[3]) == 0) fail("no K buffer writes seen");

    // two decapsulations back to back, memory only and key port only
    post_slot_job(a, OpDecaps, 2, 0, 1, desc_flags(2, 1'b0, 1'b1, 1'b0), 32'hCB02_0000, StOk,
                  1'b0);
    post_slot_job(b, OpDecaps, 2, 0, 1, desc_flags(0, 1'b0, 1'b0, 1'b1), 32'hCB02_0001, StOk,
                  1'b0);
    doorbell(b);
    doorbell(a);
    finish_job(4, "decapsulation to memory");
    finish_job(5, "decapsulation to the key port");
    key_dec[0] = delivered_key(cjobs[4]);
    key_dec[1] = delivered_key(cjobs[5]);
    if (key_dec[0] !== key_enc[0] || key_dec[1] !== key_enc[1])
      fail("decapsulation returned another key than encapsulation");

    // a consumer that stalls holds the engine
    u_key.cfg.hold = 1'b1;
    mark = u_key.cfg.beats.size();
    post_slot_job(a, OpEncaps, 3, 0, 0, desc_flags(0, 1'b0, 1'b1, 1'b1), 32'hCB03_0000, StOk);
    begin
      longint unsigned start;
      start = cycle;
      while (!key_valid && cycle - start < 300000) @(posedge clk);
    end
    if (!key_valid) fail("no key beat offered");
    wait_cycles(3000);
    reg_expect(ctx_reg(a, CtxCplTail), 32'(fw_cpl_head[a]), '1, "no record while the consumer stalls");
    reg_read(RegStatus, data);
    if (!data[2]) fail("engine not busy while the consumer stalls");
    if (!key_valid || key_share !== 1'b0 || key_ctx !== 4'(a)) fail("share 0 not held on the port");
    u_key.cfg.hold = 1'b0;
    finish_job(6, "encapsulation after a stalled consumer");
    if (u_key.cfg.beats.size() != mark + 2) fail("stalled consumer: beats lost or repeated");
    if (u_key.cfg.discarded != 0 || u_key.cfg.withdrawn != 0) fail("beats withdrawn without cause");
    admission_watch = 1'b0;
  endtask

  // abort and alarm in the middle of a key transfer
  task automatic test_keyport_stop();
    int unsigned a;
    int unsigned b;
    int unsigned mark;
    int unsigned keys;
    longint unsigned start;
    cycle_budget = 1500000;
    load_cases();
    fair_reset();
    admission_watch = 1'b1;
    a = 5;
    b = 6;
    u_key.cfg.allow_withdraw = 1'b1;
    for (int unsigned i = 0; i < 2; i++) begin
      int unsigned c;
      c = i == 0 ? a : b;
      put_param(c, 0, param_small);
      ctx_open(c, 8, 8);
      post_slot_job(c, OpKeygen, 0, 0, 0, 0, 32'hCC00_0000 + (c << 8), StOk);
      finish_job(cjobs.size() - 1, $sformatf("keygen on context %0d", c));
    end

    // abort with share 0 on the port
    u_key.cfg.hold = 1'b1;
    mark = u_key.cfg.beats.size();
    keys = u_key.cfg.keys.size();
    post_slot_job(a, OpEncaps, 1, 0, 0, desc_flags(0, 1'b0, 1'b0, 1'b1), 32'hCC01_0000, StAbort);
    start = cycle;
    while (!key_valid && cycle - start < 300000) @(posedge clk);
    if (!key_valid) fail("abort: no key beat offered");
    wait_cycles(20);
    reg_write(ctx_reg(a, CtxCtrl), 32'h3);
    finish_job(2, "abort with share 0 offered");
    if (key_valid) fail("abort: key valid after the record");
    if (u_key.cfg.withdrawn == 0) fail("abort: no beat withdrawn");
    if (u_key.cfg.beats.size() != mark) fail("abort: a beat was transferred");
    reg_write(ctx_reg(a, CtxCtrl), 32'h1);

    // alarm with share 0 taken and share 1 on the port
    mark = u_key.cfg.beats.size();
    post_slot_job(a, OpEncaps, 2, 0, 0, desc_flags(0, 1'b0, 1'b0, 1'b1), 32'hCC02_0000, StAlarm);
    start = cycle;
    while (!key_valid && cycle - start < 300000) @(posedge clk);
    u_key.cfg.hold = 1'b0;
    while (u_key.cfg.beats.size() == mark && cycle - start < 300000) @(posedge clk);
    u_key.cfg.hold = 1'b1;
    while (!key_valid && cycle - start < 300000) @(posedge clk);
    if (!key_valid || key_share !== 1'b1) fail("alarm: share 1 not offered");
    wait_cycles(10);
    alarm = 1'b1;
    wait_cycles(200);
    if (key_valid) fail("alarm: key valid during the alarm");
    alarm = 1'b0;
    finish_job(3, "alarm with share 1 offered", 1'b0);
    reg_write(RegAlarmClear, 32'h1);
    if (u_key.cfg.beats.size() != mark + 1) fail("alarm: share 1 was transferred");
    if (u_key.cfg.keys.size() != keys) fail("a key was assembled from a withdrawn transfer");

    // the next key, of another context, reaches the consumer whole
    u_key.cfg.hold = 1'b0;
    u_key.cfg.ready_pct = 40;
    post_slot_job(b, OpEncaps, 1, 0, 0, desc_flags(0, 1'b0, 1'b1, 1'b1), 32'hCC03_0000, StOk);
    finish_job(4, "key after the withdrawals");
    if (u_key.cfg.discarded != 1) fail($sformatf("consumer discarded %0d shares, expected 1",
                                                 u_key.cfg.discarded));
    if (u_key.cfg.keys.size() != keys + 1) fail("key after the withdrawals not assembled");
    else if (u_key.cfg.keys[$].ctx != b) fail("key after the withdrawals tagged with another context");

    // alarm with share 0 on the port
    u_key.cfg.hold = 1'b1;
    mark = u_key.cfg.beats.size();
    keys = u_key.cfg.keys.size();
    post_slot_job(b, OpEncaps, 2, 0, 0, desc_flags(0, 1'b0, 1'b1, 1'b1), 32'hCC04_0000, StAlarm);
    start = cycle;
    while (!key_valid && cycle - start < 300000) @(posedge clk);
    if (!key_valid || key_share !== 1'b0) fail("alarm: share 0 not offered");
    wait_cycles(10);
    alarm = 1'b1;
    wait_cycles(200);
    if (key_valid) fail("alarm: key valid during the alarm");
    alarm = 1'b0;
    finish_job(5, "alarm with share 0 offered", 1'b0);
    reg_write(RegAlarmClear, 32'h1);
    if (u_key.cfg.beats.size() != mark) fail("alarm: share 0 was transferred");

    // abort with share 0 taken and share 1 on the port
    post_slot_job(a, OpEncaps, 3, 0, 0, desc_flags(0, 1'b0, 1'b1, 1'b1), 32'hCC05_0000, StAbort);
    start = cycle;
    while (!key_valid && cycle - start < 300000) @(posedge clk);
    u_key.cfg.hold = 1'b0;
    while (u_key.cfg.beats.size() == mark && cycle - start < 300000) @(posedge clk);
    u_key.cfg.hold = 1'b1;
    while (!key_valid && cycle - start < 300000) @(posedge clk);
    if (!key_valid || key_share !== 1'b1) fail("abort: share 1 not offered");
    wait_cycles(10);
    reg_write(ctx_reg(a, CtxCtrl), 32'h3);
    finish_job(6, "abort with share 1 offered", 1'b0);
    if (key_valid) fail("abort: key valid after the record");
    if (u_key.cfg.beats.size() != mark + 1) fail("abort: share 1 was transferred");
    if (u_key.cfg.keys.size() != keys) fail("a key was assembled from an aborted transfer");
    reg_write(ctx_reg(a, CtxCtrl), 32'h1);

    // and once more a whole key
    u_key.cfg.hold = 1'b0;
    post_slot_job(b, OpEncaps, 3, 0, 0, desc_flags(0, 1'b0, 1'b0, 1'b1), 32'hCC06_0000, StOk);
    finish_job(7, "key after the second withdrawals");
    if (u_key.cfg.discarded != 2)
      fail($sformatf("consumer discarded %0d shares, expected 2", u_key.cfg.discarded));
    if (u_key.cfg.keys.size() != keys + 1 || u_key.cfg.keys[$].ctx != b)
      fail("key after the second withdrawals not assembled for its context");
    admission_watch = 1'b0;
  endtask
