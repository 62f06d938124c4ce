  // job buffers of the context tests, one 1 KB slot per job above the shared offsets
  localparam longint unsigned OffJobs = 64'hB000;
  localparam longint unsigned JobStride = 64'h400;
  localparam longint unsigned JobArea = 64'h4000;
  localparam longint unsigned JobDk0 = 64'h100;
  localparam longint unsigned JobDk1 = 64'h180;
  localparam longint unsigned JobCt = 64'h200;
  localparam longint unsigned JobKey0 = 64'h300;
  localparam longint unsigned JobKey1 = 64'h340;

  // a context that stays eligible waits through at most this many admissions of others
  localparam int unsigned FairnessBound = NumCtx - 1;

  typedef struct {
    int unsigned ctx;
    int unsigned opcode;
    int unsigned flags;
    int unsigned tag;
    int unsigned status;
    int unsigned desc_index;
    dpk_tb_block_t desc;
    dpk_tb_block_t param;
    dpk_tb_cpl_t cpl;
    bit done;
  } ctx_job_t;

  // each descriptor fetch, with the marks of the logs at that point
  typedef struct {
    longint unsigned cycle;
    int unsigned ctx;
    int unsigned desc_index;
    int unsigned entropy_mark;
    int unsigned key_mark;
    int unsigned burst_mark;
  } admission_t;

  admission_t admissions[$];
  bit admission_watch = 1'b0;

  // jobs of the running test, and per context their indices in posting order
  ctx_job_t cjobs[$];
  int unsigned corder[NumCtx][$];

  // fairness bookkeeping, kept by the tests for every context they expect to stay eligible
  bit fair_waiting[NumCtx];
  bit fair_exempt[NumCtx];
  int unsigned fair_others[NumCtx];
  int unsigned fair_rung[NumCtx];
  int unsigned fair_admitted[NumCtx];
  int unsigned fair_worst = 0;
  int unsigned jobs_modelled = 0;
  longint unsigned bytes_modelled = 0;

  function automatic int ring_owner(longint unsigned addr);
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (fw_desc_size[c] != 0 && addr >= fw_desc_base[c]
          && addr < fw_desc_base[c] + 128 * fw_desc_size[c])
        return c;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (admission_watch && rst_n && m_axi_arvalid && m_axi_arready && m_axi_arid == 0
        && m_axi_arlen == 15) begin
      int owner;
      owner = ring_owner(m_axi_araddr);
      if (owner >= 0) begin
        admissions.push_back('{cycle, owner, (m_axi_araddr - fw_desc_base[owner]) / 128,
                               u_entropy.cfg.taken.size(), u_key.cfg.beats.size(), bus_mark()});
        fair_admitted[owner]++;
        for (int unsigned c = 0; c < NumCtx; c++) begin
          if (c != owner && fair_waiting[c] && !fair_exempt[c]) fair_others[c]++;
        end
        if (fair_waiting[owner] && !fair_exempt[owner]) begin
          if (fair_others[owner] > fair_worst) fair_worst = fair_others[owner];
          if (fair_others[owner] > FairnessBound)
            fail($sformatf("context %0d admitted after %0d admissions of others, bound %0d",
                           owner, fair_others[owner], FairnessBound));
        end
        fair_others[owner] = 0;
        fair_waiting[owner] = fair_admitted[owner] < fair_rung[owner];
      end
    end
  end

  function automatic void fair_reset();
    foreach (fair_waiting[c]) begin
      fair_waiting[c] = 1'b0;
      fair_exempt[c] = 1'b0;
      fair_others[c] = 0;
      fair_rung[c] = 0;
      fair_admitted[c] = 0;
    end
    fair_worst = 0;
    admissions.delete();
    cjobs.delete();
    foreach (corder[c]) corder[c].delete();
  endfunction

  // a doorbell that makes descriptors pending starts the context's wait
  task automatic fair_doorbell(input int unsigned ctx, input int unsigned posted);
    doorbell(ctx);
    if (!fair_waiting[ctx] && fair_admitted[ctx] < fair_rung[ctx] + posted) begin
      fair_waiting[ctx] = 1'b1;
      fair_others[ctx] = 0;
    end
    fair_rung[ctx] += posted;
  endtask

  function automatic longint unsigned job_base(int unsigned ctx, int unsigned slot);
    return region(ctx) + OffJobs + JobStride * slot;
  endfunction

  // a descriptor on the slot buffers: encapsulation reads the ek of keygen slot kg, and
  // decapsulation also its dk and the ciphertext of encapsulation slot enc
  function automatic dpk_tb_desc_t slot_desc(int unsigned ctx, int unsigned opcode, int unsigned slot,
                                             int unsigned kg, int unsigned enc, int unsigned flags,
                                             int unsigned tag);
    dpk_tb_desc_t d;
    d.opcode = opcode;
    d.flags = flags;
    d.tag = tag;
    d.addr[0] = region(ctx) + OffParam;
    foreach (d.addr[i]) if (i > 0) d.addr[i] = 0;
    if (opcode == OpKeygen) begin
      d.addr[1] = job_base(ctx, slot);
      d.addr[2] = job_base(ctx, slot) + JobDk0;
      d.addr[3] = job_base(ctx, slot) + JobDk1;
    end else begin
      d.addr[1] = job_base(ctx, kg);
      d.addr[4] = job_base(ctx, opcode == OpEncaps ? slot : enc) + JobCt;
      d.addr[5] = job_base(ctx, slot) + JobKey0;
      d.addr[6] = job_base(ctx, slot) + JobKey1;
      if (opcode == OpDecaps) begin
        d.addr[2] = job_base(ctx, kg) + JobDk0;
        d.addr[3] = job_base(ctx, kg) + JobDk1;
      end
    end
    return d;
  endfunction

  function automatic int unsigned random_key_flags(int unsigned lanes_log2);
    case ($urandom_range(2))
      0: return desc_flags(lanes_log2, 1'b0, 1'b1, 1'b0);
      1: return desc_flags(lanes_log2, 1'b0, 1'b0, 1'b1);
      default: return desc_flags(lanes_log2, 1'b0, 1'b1, 1'b1);
    endcase
  endfunction

  // the k-th admission of a context
  function automatic int find_admission(int unsigned ctx, int unsigned k);
    int unsigned seen;
    seen = 0;
    foreach (admissions[i]) begin
      if (admissions[i].ctx == ctx) begin
        if (seen == k) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  // read every new record of a context and match it with its next job, which the scoreboard
  // checks once the admission after it is known
  task automatic take_records(input int unsigned ctx, inout int unsigned taken,
                              output int unsigned count);
    logic [31:0] data;
    count = 0;
    reg_read(ctx_reg(ctx, CtxCplTail), data);
    while (data[15:0] != 16'(fw_cpl_head[ctx])) begin
      longint unsigned addr;
      dpk_tb_cpl_t cpl;
      addr = fw_cpl_base[ctx] + 16 * fw_cpl_head[ctx];
      cpl = cpl_decode(u_mem.store.read64(addr), u_mem.store.read64(addr + 8));
      if (taken >= corder[ctx].size()) begin
        fail($sformatf("context %0d wrote a record with no job left (tag 0x%08h)", ctx, cpl.tag));
      end else begin
        cjobs[corder[ctx][taken]].cpl = cpl;
        cjobs[corder[ctx][taken]].done = 1'b1;
        taken++;
      end
      count++;
      fw_cpl_head[ctx] = (fw_cpl_head[ctx] + 1) % fw_cpl_size[ctx];
      reg_write(ctx_reg(ctx, CtxCplHead), fw_cpl_head[ctx]);
    end
  endtask

  // bursts of a job stay inside its own context's region
  function automatic void check_isolation(int unsigned index, string what);
    int unsigned last;
    admission_t a;
    a = admissions[index];
    last = (index + 1 < admissions.size()) ? admissions[index+1].burst_mark : bus_mark();
    for (int unsigned i = a.burst_mark; i < last; i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (b.addr < region(a.ctx) || b.addr + 8 * b.beats > region(a.ctx) + RegionBytes)
        fail($sformatf("%s: %s of %0d beats at 0x%08h outside context %0d", what,
                       b.write ? "write" : "read", b.beats, b.addr, a.ctx));
    end
  endfunction

  // key pairs delivered by one job, and the K buffers it wrote
  task automatic check_job_key(input ctx_job_t job, input int unsigned index, input string what);
    int unsigned first;
    int unsigned last;
    int unsigned pairs;
    logic [255:0] key;
    admission_t a;
    a = admissions[index];
    first = a.key_mark;
    last = (index + 1 < admissions.size()) ? admissions[index+1].key_mark : u_key.cfg.beats.size();
    pairs = 0;
    for (int unsigned i = first; i < last; i++) begin
      if (u_key.cfg.beats[i].ctx != job.ctx)
        fail($sformatf("%s: key beat tagged with context %0d", what, u_key.cfg.beats[i].ctx));
      if (u_key.cfg.beats[i].share != (i - first) % 2)
        fail($sformatf("%s: key beat %0d carries share %0d", what, i - first,
                       u_key.cfg.beats[i].share));
    end
    if (job.opcode == OpKeygen || job.status != StOk || !job.flags[FlagKeyPort]) begin
      if (last != first) fail($sformatf("%s: %0d key beats, expected none", what, last - first));
      return;
    end
    if (last - first != 2) begin
      fail($sformatf("%s: %0d key beats, expected 2", what, last - first));
      return;
    end
    key = u_key.cfg.beats[first].data ^ u_key.cfg.beats[first+1].data;
    if (u_key.cfg.beats[first].data == u_key.cfg.beats[first+1].data)
      fail($sformatf("%s: the two key shares are equal", what));
    foreach (u_key.cfg.keys[i]) if (u_key.cfg.keys[i].share0 == u_key.cfg.beats[first].data) pairs++;
    if (pairs != 1) fail($sformatf("%s: the consumer assembled %0d keys from the beats", what, pairs));
    if (job.flags[FlagKeyMem]) begin
      logic [255:0] key_mem;
      for (int j = 0; j < 4; j++)
        key_mem[64*j+:64] = u_mem.store.read64(job.desc[6] + 8 * j)
            ^ u_mem.store.read64(job.desc[7] + 8 * j);
      if (key_mem != key) fail($sformatf("%s: key port and K buffers hold different keys", what));
    end
  endtask

  // the scoreboard's view of a job: the model runs it on the context's job area, the entropy words
  // and key beats from its admission to the next, and is left out where no admission was seen
  function automatic sb_job_t ctx_check_job(input ctx_job_t job, input int index,
                                            input string what);
    sb_job_t check;
    int unsigned entropy_end;
    check = sb_model_job(job.ctx, job.desc, job.param, job.desc_index, job.status, what);
    if (index < 0) begin
      check.use_model = 1'b0;
      return check;
    end
    entropy_end = (index + 1 < admissions.size()) ? admissions[index+1].entropy_mark
        : u_entropy.cfg.taken.size();
    check.key_first = admissions[index].key_mark;
    check.key_last = (index + 1 < admissions.size()) ? admissions[index+1].key_mark : -1;
    sb_entropy_taken(check, admissions[index].entropy_mark, entropy_end);
    sb_image(check, region(job.ctx) + OffJobs, JobArea / 8);
    return check;
  endfunction

  // the old entry point, whose callers check the record themselves
  task automatic model_job(input ctx_job_t job, input int unsigned index);
    sb_job_t check;
    int unsigned agreed;
    agreed = sb_jobs_agreed;
    check = ctx_check_job(job, index, $sformatf("context %0d tag 0x%08h", job.ctx, job.tag));
    check.record_checked = 1'b1;
    sb_check(check, job.cpl);
    if (sb_jobs_agreed != agreed) jobs_modelled++;
  endtask

  // jobs of a random mix of operations on all sixteen contexts at once
  task automatic test_ctx_mix();
    int unsigned taken[NumCtx];
    int unsigned posted[NumCtx];
    bit irq_en[NumCtx];
    int unsigned ctx_list[$];
    int unsigned full_ctx;
    int unsigned abort_ctx;
    int unsigned window_ctx;
    int unsigned bus_ctx;
    int unsigned first_wave;
    int unsigned done_count;
    bit aborted;
    bit released;
    longint unsigned start;
    int unsigned agreed_mark;
    longint unsigned bytes_mark;
    logic [31:0] data;
    dpk_tb_param_t p;

    cycle_budget = 3000000;
    load_cases();
    fair_reset();
    admission_watch = 1'b1;
    u_mem.cfg.backpressure($urandom_range(95, 60));
    u_entropy.cfg.valid_pct = $urandom_range(100, 60);
    u_key.cfg.ready_pct = $urandom_range(90, 30);
    u_key.cfg.stall_pct = 5;
    u_key.cfg.stall_max = 200;
    u_key.cfg.allow_withdraw = 1'b1;

    // four contexts with a part to play, the others plain
    for (int unsigned c = 0; c < NumCtx; c++) ctx_list.push_back(c);
    ctx_list.shuffle();
    full_ctx = ctx_list[0];
    abort_ctx = ctx_list[1];
    window_ctx = ctx_list[2];
    bus_ctx = ctx_list[3];
    $display("mix: full ring on context %0d, abort on %0d, window error on %0d, bus error on %0d",
             full_ctx, abort_ctx, window_ctx, bus_ctx);

    for (int unsigned c = 0; c < NumCtx; c++) begin
      int unsigned count;
      int unsigned kg;
      int unsigned enc;
      int unsigned enc_kg;
      bit have_enc;
      irq_en[c] = $urandom_range(1);
      put_param(c, 0, param_small);
      put_param(c, 1, param_hqc1);
      ctx_open(c, 8, c == full_ctx ? 2 : 8, 1'b1, irq_en[c]);
      taken[c] = 0;
      count = (c == full_ctx || c == abort_ctx) ? 3 : $urandom_range(3, c == bus_ctx ? 2 : 1);
      kg = 0;
      have_enc = 1'b0;
      for (int unsigned j = 0; j < count; j++) begin
        ctx_job_t job;
        dpk_tb_desc_t d;
        int unsigned op;
        int unsigned lanes;
        int unsigned tag;
        tag = 32'hC700_0000 | (c << 8) | j;
        lanes = $urandom_range(2);
        op = OpKeygen;
        if (j > 0) op = have_enc ? $urandom_range(OpDecaps, OpKeygen) : $urandom_range(
            OpEncaps, OpKeygen);
        if (op == OpKeygen) d = slot_desc(c, op, j, 0, 0, desc_flags(lanes, 1'b0, 1'b0, 1'b0), tag);
        else
          d = slot_desc(c, op, j, op == OpDecaps ? enc_kg : kg, enc, random_key_flags(lanes), tag);
        job.status = StOk;
        p = param_small;

        // a long job to abort, on its own buffers
        if (c == abort_ctx && j == 0) begin
          d = job_desc(c, OpKeygen, tag, 1);
          p = param_hqc1;
          job.status = StAbort;
        end

        // dk share 1 in the next context's window
        if (c == window_ctx && j == count - 1) begin
          d = slot_desc(c, OpKeygen, j, 0, 0, 0, tag);
          d.addr[3] = job_base((c + 1) % NumCtx, j) + JobDk1;
          op = OpKeygen;
          job.status = StWindow;
        end

        // an error response on dk share 1
        if (c == bus_ctx && j == count - 1) begin
          d = slot_desc(c, OpKeygen, j, 0, 0, 0, tag);
          u_mem.cfg.err_resp = RespSlvErr;
          u_mem.cfg.err_lo = d.addr[3] + 8;
          u_mem.cfg.err_hi = d.addr[3] + 16;
          op = OpKeygen;
          job.status = StBus;
        end

        if (op == OpKeygen && job.status == StOk) kg = j;
        if (op == OpEncaps) begin
          enc = j;
          enc_kg = kg;
          have_enc = 1'b1;
        end
        job.ctx = c;
        job.opcode = d.opcode;
        job.flags = d.flags;
        job.tag = tag;
        job.desc = desc_block(d);
        job.param = param_block(p);
        job.done = 1'b0;
        post(c, job.desc, job.desc_index, 1'b0);
        corder[c].push_back(cjobs.size());
        cjobs.push_back(job);
      end
      posted[c] = count;
    end

    // every doorbell rung while the first fetch waits on the bus
    fair_exempt[full_ctx] = 1'b1;
    u_mem.cfg.ar_hold = 1'b1;
    ctx_list.shuffle();
    foreach (ctx_list[i]) fair_doorbell(ctx_list[i], posted[ctx_list[i]]);
    u_mem.cfg.ar_hold = 1'b0;

    // the full ring is drained and the aborted context enabled again after the first wave
    first_wave = 0;
    foreach (cjobs[i]) if (cjobs[i].ctx != full_ctx && cjobs[i].ctx != abort_ctx) first_wave++;
    first_wave++;
    done_count = 0;
    aborted = 1'b0;
    released = 1'b0;
    start = cycle;
    while (done_count < cjobs.size()) begin
      if (cycle - start > 2500000) begin
        fail($sformatf("mix: %0d of %0d records after %0d cycles", done_count, cjobs.size(),
                       cycle - start));
        break;
      end
      if (!aborted) begin
        reg_read(RegStatus, data);
        if (data[2] && data[11:8] == 4'(abort_ctx)) begin
          wait_cycles($urandom_range(3000, 500));
          reg_write(ctx_reg(abort_ctx, CtxCtrl), {29'd0, irq_en[abort_ctx], 2'b11});
          fair_exempt[abort_ctx] = 1'b1;
          aborted = 1'b1;
        end
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        int unsigned count;
        if (c == full_ctx && !released) continue;
        take_records(c, taken[c], count);
        done_count += count;
      end
      if (!released && done_count >= first_wave) begin
        // the full ring holds its first record, the aborted context its pending descriptors
        reg_expect(ctx_reg(full_ctx, CtxCplTail), 32'h1, '1, "full ring: CPL_TAIL");
        reg_expect(ctx_reg(full_ctx, CtxDescHead), 32'h1, '1, "full ring: DESC_HEAD");
        reg_expect(ctx_reg(full_ctx, CtxStatus), 32'h6, 32'h7, "full ring: pending and full");
        reg_expect(ctx_reg(abort_ctx, CtxCtrl), {29'd0, irq_en[abort_ctx], 2'b00}, 32'h7,
                   "aborted context: CTRL");
        reg_expect(ctx_reg(abort_ctx, CtxDescHead), 32'h1, '1, "aborted context: DESC_HEAD");
        reg_expect(ctx_reg(abort_ctx, CtxStatus), 32'h2, 32'h3, "aborted context: pending");
        reg_write(ctx_reg(abort_ctx, CtxCtrl), {29'd0, irq_en[abort_ctx], 2'b01});
        released = 1'b1;
      end
      wait_cycles(50);
    end
    $display("mix: %0d jobs in %0d cycles, longest wait %0d admissions of others", cjobs.size(),
             cycle - start, fair_worst);
    agreed_mark = sb_jobs_agreed;
    bytes_mark = sb_bytes_agreed;
    u_mem.cfg.err_hi = 0;

    // interrupts of the contexts with IRQ_EN only
    begin
      logic [15:0] expected;
      expected = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        expected[c] = irq_en[c];
        reg_expect(ctx_reg(c, CtxIrq), 32'h1, 32'h3, $sformatf("context %0d IRQ", c));
      end
      reg_expect(RegIrqStatus, 32'(expected), '1, "IRQ_STATUS after the mix");
      wait_cycles(2);
      if (irq !== (expected != 0)) fail($sformatf("irq_o %b with IRQ_STATUS 0x%04h", irq, expected));
      for (int unsigned c = 0; c < NumCtx; c++) reg_write(ctx_reg(c, CtxIrq), 32'h1);
      wait_cycles(2);
      reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after the clears");
      if (irq !== 1'b0) fail("irq_o high after the clears");
    end

    // order, isolation, keys and results of every job
    for (int unsigned c = 0; c < NumCtx; c++) begin
      for (int unsigned k = 0; k < corder[c].size(); k++) begin
        ctx_job_t job;
        sb_job_t check;
        int index;
        string what;
        job = cjobs[corder[c][k]];
        what = $sformatf("context %0d job %0d (opcode %0d)", c, k, job.opcode);
        index = find_admission(c, k);
        if (!job.done) continue;
        check = ctx_check_job(job, index, what);
        sb_check(check, job.cpl);
        if (index < 0) begin
          fail($sformatf("%s: no descriptor fetch seen", what));
          continue;
        end
        if (admissions[index].desc_index != job.desc_index)
          fail($sformatf("%s: fetched from slot %0d, posted to %0d", what,
                         admissions[index].desc_index, job.desc_index));
        check_isolation(index, what);
        check_job_key(job, index, what);
      end
    end
    jobs_modelled = sb_jobs_agreed - agreed_mark;
    bytes_modelled = sb_bytes_agreed - bytes_mark;
`ifdef DPK_MODEL
    begin
      int unsigned ok_jobs;
      ok_jobs = 0;
      foreach (cjobs[i]) if (cjobs[i].done && cjobs[i].status == StOk) ok_jobs++;
      if (jobs_modelled != ok_jobs)
        fail($sformatf("mix: %0d of %0d jobs agree with the model", jobs_modelled, ok_jobs));
      $display("mix: %0d jobs agree with the model over %0d bytes", jobs_modelled, bytes_modelled);
    end
`else
    fail("the context mix compares every job with the reference model, which this build lacks");
`endif
    admission_watch = 1'b0;
  endtask

  // an abort in each step of a key generation while a job of another context waits
  task automatic test_ctx_abort_steps();
    dpk_unit_vec_t steps[$];
    string names[$];
    int unsigned a;
    int unsigned b;
    cycle_budget = 3000000;
    load_cases();
    fair_reset();
    admission_watch = 1'b1;
    a = $urandom_range(NumCtx - 1);
    b = (a + $urandom_range(NumCtx - 1, 1)) % NumCtx;
    put_param(a, 1, param_hqc1);
    put_param(b, 0, param_small);
    ctx_open(a, 16, 16);
    ctx_open(b, 16, 16);
    u_entropy.cfg.valid_pct = 80;
    u_mem.cfg.backpressure(80);

    // unit sets of the key-generation steps in the specification's table
    steps = '{
        dpk_unit_vec_t'(1 << UnitPrng),
        dpk_unit_vec_t'((1 << UnitPrng) | (1 << UnitRoute)),
        dpk_unit_vec_t'((1 << UnitPrng) | (1 << UnitKeccak) | (1 << UnitRoute)),
        dpk_unit_vec_t'((1 << UnitPrng) | (1 << UnitKeccak) | (1 << UnitConv) | (1 << UnitSamp)
                        | (1 << UnitRoute)),
        dpk_unit_vec_t'((1 << UnitPrng) | (1 << UnitKeccak) | (1 << UnitSamp) | (1 << UnitRoute)),
        dpk_unit_vec_t'((1 << UnitPrng) | (1 << UnitConv) | (1 << UnitMul) | (1 << UnitRoute)),
        dpk_unit_vec_t'((1 << UnitDma) | (1 << UnitRoute))
    };
    names = '{"reseed", "seed draw", "I(seed_KEM)", "y and x", "h", "x + h * y", "write ek and dk"};
    // the long steps again at random points, where a stalled stream can meet the abort
    for (int unsigned r = 0; r < 12; r++) begin
      int unsigned k;
      k = 3 + r % 3;
      steps.push_back(steps[k]);
      names.push_back(names[k]);
    end
    foreach (steps[k]) begin
      ctx_job_t job;
      dpk_tb_desc_t d;
      longint unsigned start;
      int unsigned tag;
      tag = 32'hCA00_0000 | (k << 8) | a;
      d = job_desc(a, OpKeygen, tag, 1);
      job.ctx = a;
      job.opcode = OpKeygen;
      job.flags = 0;
      job.tag = tag;
      job.status = StAbort;
      job.desc = desc_block(d);
      job.param = param_block(param_hqc1);
      job.done = 1'b0;
      post(a, job.desc, job.desc_index);
      cjobs.push_back(job);
      reg_poll(ctx_reg(a, CtxStatus), 32'h1, 32'h1, 5000, "job to abort running");
      if (k < 7) post_slot_job(b, OpKeygen, k, 0, 0, 0, 32'hCA00_0000 | (k << 8) | b, StOk);

      // abort a few cycles into the step
      start = cycle;
      while (dut.seq_all_unit_en != steps[k] && cycle - start < 200000) @(posedge clk);
      if (dut.seq_all_unit_en != steps[k]) fail($sformatf("step %s never seen", names[k]));
      wait_cycles(k < 7 ? $urandom_range(12) : $urandom_range(2000));
      $display("abort: context %0d in step %s at cycle %0d", a, names[k], cycle);
      reg_write(ctx_reg(a, CtxCtrl), 32'h3);
      if (k < 7) begin
        finish_job(cjobs.size() - 2, $sformatf("abort in step %s", names[k]));
        finish_job(cjobs.size() - 1, $sformatf("job queued behind the abort in step %s",
                                                    names[k]));
      end else finish_job(cjobs.size() - 1, $sformatf("abort in step %s", names[k]));
      reg_expect(ctx_reg(a, CtxCtrl), 32'h0, 32'h3, "CTRL after the abort");
      reg_write(ctx_reg(a, CtxCtrl), 32'h1);
    end
    admission_watch = 1'b0;
  endtask
