  // buffers of a job, two slots per context so back-to-back jobs keep their outputs apart
  localparam longint unsigned KgOffEk = 64'h8000;
  localparam longint unsigned KgEkStride = 64'h2000;
  localparam longint unsigned KgOffDk0 = 64'hC000;
  localparam longint unsigned KgOffDk1 = 64'hD000;
  localparam longint unsigned KgDkStride = 64'h200;

  typedef struct {
    int unsigned ctx;
    int unsigned slot;
    string set;
    dpk_tb_block_t desc;
    dpk_tb_block_t param;
    int unsigned n;
    int unsigned ek_len;
    int unsigned dk_len;
    longint unsigned ek;
    longint unsigned dk0;
    longint unsigned dk1;
    int unsigned ek_fill;
    int unsigned dk0_fill;
    int unsigned dk1_fill;
    longint unsigned cpl_addr;
    longint unsigned posted;
    int unsigned key_mark;
  } kg_job_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned id;
  } kg_range_t;

  dpk_tb_param_t kg_param[string];
  dpk_tb_block_t kg_param_block[string];
  kg_range_t kg_write_ranges[$];
  kg_range_t kg_read_ranges[$];
  int unsigned kg_entropy_cutoff = 16;
  int unsigned kg_jobs_checked = 0;
  int unsigned kg_jobs_expected = 0;
  // compare the bytes the model leaves alone with their prefill as well
  bit kg_check_gaps = 1'b0;

  // parameter sets, each checked against the values it must hold
  task automatic kg_load(input string set, input int unsigned n, input int unsigned omega,
                         input int unsigned omega_r, input int unsigned n1, input int unsigned k,
                         input int unsigned delta, input int unsigned rm_dup);
    dpk_tb_param_t p;
    dpk_tb_block_t block;
    load_param({set, ".hex"}, p, block);
    if (p.n != n || p.omega != omega || p.omega_r != omega_r || p.n1 != n1 || p.k != k
        || p.delta != delta || p.rm_dup != rm_dup || p.l != n1 * 128 * rm_dup
        || p.n_mu != (1 << 24) / n || p.threshold != p.n_mu * n || p.field_poly != 'h1D
        || p.gen_poly[7:0] == 0 || p.layout != default_layout(n, p.l))
      fail({set, ".hex does not hold the expected parameter set"});
    kg_param[set] = p;
    kg_param_block[set] = block;
  endtask

  task automatic kg_load_all();
    kg_load("kg_param_hqc1", 17669, 66, 75, 46, 16, 15, 3);
    kg_load("kg_param_hqc1w", 17669, 67, 76, 46, 16, 15, 3);
    kg_load("kg_param_hqc3", 35851, 100, 114, 56, 24, 16, 5);
    kg_load("kg_param_hqc3w", 35851, 101, 115, 56, 24, 16, 5);
    kg_load("kg_param_hqc5", 57637, 131, 149, 90, 32, 29, 5);
    kg_load("kg_param_hqc5w", 57637, 132, 150, 90, 32, 29, 5);
  endtask

  // a conformant block against the standard's values; its generator must be that of the
  // first-release block of the same level, which kg_load_all has loaded
  task automatic kg_load_std_set(input string set, input int unsigned n, input int unsigned omega,
                                 input int unsigned omega_r, input int unsigned n1,
                                 input int unsigned k, input int unsigned delta,
                                 input int unsigned rm_dup, input int unsigned ek_len,
                                 input int unsigned dk_len, input int unsigned ct_len,
                                 input string same_code);
    dpk_tb_param_t p;
    dpk_tb_block_t block;
    logic [3:0][63:0] layout;
    int unsigned s_bytes;
    int unsigned v_bytes;
    load_param({set, ".hex"}, p, block);
    s_bytes = (n + 7) / 8;
    v_bytes = n1 * 16 * rm_dup;
    layout[0] = 64'h0000_4688_0088_0008;
    layout[1] = {3'd0, 5'd16, 2'd0, 6'd32, 16'(ek_len), 16'd32, 16'd0};
    layout[2] = {16'(dk_len), 16'(32 + k), 16'd32, 16'd0};
    layout[3] = {16'(ct_len), 16'(s_bytes + v_bytes), 16'(s_bytes), 16'd0};
    if (p.n != n || p.omega != omega || p.omega_r != omega_r || p.n1 != n1 || p.k != k
        || p.delta != delta || p.rm_dup != rm_dup || p.l != n1 * 128 * rm_dup
        || p.n_mu != (1 << 24) / n || p.threshold != p.n_mu * n || p.field_poly != 'h1D
        || p.dom_g != 0 || p.dom_h != 1 || p.dom_i != 2 || p.dom_j != 3 || p.dom_xof != 1
        || p.hash_sha3 != 5'h0F || p.hash_rate72 != 5'h05 || p.sigma_bytes != k
        || !p.ks_std || !p.fw_be || !p.fw_chunk || !p.fwr_pad
        || ek_len != 32 + s_bytes || dk_len != 64 + k || ct_len != s_bytes + v_bytes + 16
        || p.layout != layout || !kg_param.exists(same_code)
        || p.gen_poly != kg_param[same_code].gen_poly)
      fail({set, ".hex does not hold the standard's parameter block"});
    kg_param[set] = p;
    kg_param_block[set] = block;
  endtask

  task automatic kg_load_std();
    kg_load_std_set("kg_param_hqc1_std", 17669, 66, 75, 46, 16, 15, 3, 2241, 80, 4433,
                    "kg_param_hqc1");
    kg_load_std_set("kg_param_hqc3_std", 35851, 100, 114, 56, 24, 16, 5, 4514, 88, 8978,
                    "kg_param_hqc3");
    kg_load_std_set("kg_param_hqc5_std", 57637, 131, 149, 90, 32, 29, 5, 7237, 96, 14421,
                    "kg_param_hqc5");
  endtask

  task automatic kg_open(input int unsigned ctx, input int unsigned size = 8);
    ctx_open(ctx, size, size);
    kg_write_ranges.push_back('{fw_cpl_base[ctx], fw_cpl_base[ctx] + 16 * size, 0});
    kg_read_ranges.push_back('{fw_desc_base[ctx], fw_desc_base[ctx] + 128 * size, 0});
  endtask

  // descriptor for one lane, buffers prefilled so that a missing write shows
  function automatic kg_job_t kg_make(input int unsigned ctx, input int unsigned slot,
                                      input string set, input longint unsigned ek_shift = 0);
    kg_job_t job;
    dpk_tb_desc_t d;
    int unsigned buffer;
    buffer = slot % 2;
    job.ctx = ctx;
    job.slot = slot;
    job.set = set;
    job.param = kg_param_block[set];
    job.n = kg_param[set].n;
    job.ek_len = job.param[13][47:32];
    job.dk_len = job.param[14][63:48];
    job.ek = region(ctx) + KgOffEk + KgEkStride * buffer + ek_shift;
    job.dk0 = region(ctx) + KgOffDk0 + KgDkStride * buffer;
    job.dk1 = region(ctx) + KgOffDk1 + KgDkStride * buffer;
    job.cpl_addr = 0;
    job.posted = cycle;
    job.key_mark = u_key.cfg.beats.size();
    d.opcode = OpKeygen;
    d.flags = desc_flags(0, 1'b0, 1'b0, 1'b0);
    d.tag = 32'h4B00_0000 | (ctx << 16) | (slot << 8) | (kg_fill & 8'hFF);
    d.addr[0] = region(ctx) + OffParam + 128 * (slot % 32);
    d.addr[1] = job.ek;
    d.addr[2] = job.dk0;
    d.addr[3] = job.dk1;
    for (int i = 4; i < 7; i++) d.addr[i] = 0;
    job.desc = desc_block(d);
    return job;
  endfunction

  // place the parameter block, the prefilled outputs and the descriptor, optionally ring
  task automatic kg_post(input int unsigned ctx, input string set, output kg_job_t job,
                         input bit ring = 1'b1, input longint unsigned ek_shift = 0);
    int unsigned slot;
    job = kg_make(ctx, fw_desc_tail[ctx], set, ek_shift);
    u_mem.store.write_block(job.desc[1], job.param);
    job.ek_fill = kg_prefill(job.ek, job.ek_len);
    job.dk0_fill = kg_prefill(job.dk0, job.dk_len);
    job.dk1_fill = kg_prefill(job.dk1, job.dk_len);
    kg_write_ranges.push_back('{job.ek, job.ek + span_of(job.ek_len), 0});
    kg_write_ranges.push_back('{job.dk0, job.dk0 + span_of(job.dk_len), 0});
    kg_write_ranges.push_back('{job.dk1, job.dk1 + span_of(job.dk_len), 1});
    kg_read_ranges.push_back('{job.desc[1], job.desc[1] + 128, 0});
    post(ctx, job.desc, slot, ring);
    if (slot != job.slot) fail("descriptor slot bookkeeping");
  endtask

  function automatic int kg_find_record(longint unsigned addr);
    for (int i = kg_records.size() - 1; i >= 0; i--) if (kg_records[i].addr == addr) return i;
    return -1;
  endfunction

  // the scoreboard's view of a keygen job, its entropy words taken from the monitor's record
  function automatic sb_job_t kg_check_job(input kg_job_t job, input int unsigned status,
                                           input kg_record_t rec);
    sb_job_t check;
    check = sb_model_job(job.ctx, job.desc, job.param, job.slot, status,
                         $sformatf("%s job on context %0d slot %0d", job.set, job.ctx, job.slot));
    check.entropy_cutoff = kg_entropy_cutoff;
    for (int unsigned i = rec.entropy_start; i < rec.entropy_end; i++)
      check.entropy.push_back(kg_entropy[i]);
    // a KEM job posted in between clears the key log, which leaves the mark past its end
    check.key_first = job.key_mark > u_key.cfg.beats.size() ? 0 : job.key_mark;
    if (kg_check_gaps) begin
      check.fill0[SbEk] = job.ek_fill;
      check.fill0[SbDk] = job.dk0_fill;
      check.fill1[SbDk] = job.dk1_fill;
    end
    check.dump_label = $sformatf("%s %0d %0d", job.set, job.ctx, job.slot);
    return check;
  endfunction

  // completion of the context's next record, checked against the job
  task automatic kg_collect(inout kg_job_t job, input int unsigned status,
                            input int unsigned budget, output kg_record_t rec);
    dpk_tb_cpl_t cpl;
    sb_job_t check;
    int index;
    job.cpl_addr = fw_cpl_base[job.ctx] + 16 * fw_cpl_head[job.ctx];
    wait_cpl(job.ctx, cpl, budget);
    index = kg_find_record(job.cpl_addr);
    if (index < 0) begin
      rec = '{default: 0};
      check = kg_check_job(job, status, rec);
      check.use_model = 1'b0;
      sb_check(check, cpl);
`ifndef DPK_NETLIST
      fail($sformatf("no record write to 0x%08h seen, %0d entropy words taken, sweep %s, unit enables %b",
                     job.cpl_addr, kg_entropy.size() - kg_entropy_mark,
                     kg_sweep_first == 0 ? "not started" : "started", dut.seq_all_unit_en));
`else
      fail($sformatf("no record write to 0x%08h seen, %0d entropy words taken", job.cpl_addr,
                     kg_entropy.size() - kg_entropy_mark));
`endif
      return;
    end
    rec = kg_records[index];
    kg_expect_zero_checked(job.cpl_addr);
    $display("%s: context %0d slot %0d status %s, %0d cycles, %0d entropy words", job.set,
             job.ctx, job.slot, status_name(cpl.status), cpl.cycles,
             rec.entropy_end - rec.entropy_start);
    check = kg_check_job(job, status, rec);
    check.doorbell_to_record = rec.cycle - job.posted;
`ifndef DPK_NETLIST
    if (status == StOk) check.sweep_cycles = rec.sweep_last - rec.sweep_first;
    if (status == StOk && rec.sweep_first == 0) fail("no multiplier sweep seen in the job");
`endif
    sb_check(check, cpl);
    kg_jobs_checked++;
  endtask

  // the old entry point, whose callers check the record themselves
  task automatic kg_score(input kg_job_t job, input dpk_tb_cpl_t cpl, input kg_record_t rec);
    sb_job_t check;
    check = kg_check_job(job, StOk, rec);
    check.record_checked = 1'b1;
    check.dump_label = "";
    sb_check(check, cpl);
  endtask

  function automatic bit kg_inside(ref kg_range_t ranges[$], input dpk_tb_bus_rec_t b);
    foreach (ranges[i])
      if (b.addr >= ranges[i].lo && b.addr + 8 * b.beats <= ranges[i].hi && b.id == ranges[i].id)
        return 1'b1;
    return 1'b0;
  endfunction

  // every burst of the test hits a buffer of a job with the right share ID
  function automatic void kg_check_bursts();
    foreach (u_mem.store.bursts[i]) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (b.write ? !kg_inside(kg_write_ranges, b) : !kg_inside(kg_read_ranges, b))
        fail($sformatf("%s burst of %0d beats at 0x%08h with ID %0d is outside the job buffers",
                       b.write ? "write" : "read", b.beats, b.addr, b.id));
    end
    if (u_key.cfg.beats.size() != 0) fail("key generation sent beats on the key port");
  endfunction

  task automatic kg_finish();
    kg_check_bursts();
    if (kg_jobs_checked < kg_jobs_expected || kg_jobs_expected == 0)
      fail($sformatf("%0d of %0d jobs checked", kg_jobs_checked, kg_jobs_expected));
    finish_test();
  endtask

  localparam int unsigned KgJobBudget = 400000;
  localparam logic [31:0] KgCtrlEnable = 32'h1;
  localparam logic [31:0] KgCtrlAbort = 32'h2;

  function automatic logic [11:0] kg_ctrl(int unsigned ctx);
    return ctx_reg(ctx, CtxCtrl);
  endfunction

  // context registers after a job that ended with the given status
  task automatic kg_expect_ctx(input int unsigned ctx, input bit enable, input bit pending,
                               input int unsigned status, input int unsigned head,
                               input string what);
    reg_expect(ctx_reg(ctx, CtxCtrl), {31'd0, enable}, 32'h0000_0003, {what, ", CTRL"});
    reg_expect(ctx_reg(ctx, CtxStatus), {16'd0, 8'(status), 6'd0, pending, 1'b0},
               32'h0000_FF0B, {what, ", context STATUS"});
    reg_expect(ctx_reg(ctx, CtxDescHead), head, 32'h0000_FFFF, {what, ", DESC_HEAD"});
    reg_expect(ctx_reg(ctx, CtxIrq), 32'h1, 32'h3, {what, ", IRQ"});
  endtask

  // one job per parameter set, the two largest sets in targets of their own
  task automatic test_kg_basic(input int unsigned group);
    string sets[$];
    kg_job_t job;
    kg_record_t rec;
    int unsigned ctx;
    bit largest;
    kg_load_all();
    largest = group != 0;
    case (group)
      0: sets = '{"kg_param_hqc1", "kg_param_hqc1w", "kg_param_hqc3", "kg_param_hqc3w"};
      1: sets = '{"kg_param_hqc5"};
      default: sets = '{"kg_param_hqc5w"};
    endcase
    cycle_budget = 100000 + sets.size() * KgJobBudget;
    kg_jobs_expected = sets.size();
    kg_sweep_sampling = 1'b1;
    foreach (sets[i]) begin
      ctx = largest ? 13 + group : 3 * i;
      kg_open(ctx);
      kg_post(ctx, sets[i], job);
      kg_collect(job, StOk, KgJobBudget, rec);
      kg_expect_secret_in_sweep(rec, sets[i]);
      kg_expect_ctx(ctx, 1'b1, 1'b0, StOk, 1, sets[i]);
    end
    kg_expect_idle(500, "after the last job");
  endtask

  // two jobs on each of four contexts, posted before the first one ends
  task automatic test_kg_back_to_back();
    int unsigned contexts[4] = '{2, 5, 9, 14};
    kg_job_t jobs[8];
    kg_record_t rec;
    int unsigned first;
    kg_load_all();
    cycle_budget = 8 * 120000;
    kg_jobs_expected = 8;
    foreach (contexts[i]) kg_open(contexts[i]);
    first = kg_records.size();
    for (int j = 0; j < 2; j++)
      foreach (contexts[i])
        kg_post(contexts[i], ((i + j) % 2 == 0) ? "kg_param_hqc1" : "kg_param_hqc1w",
                jobs[4 * j + i], 1'b0);
    foreach (contexts[i]) doorbell(contexts[i]);

    for (int j = 0; j < 2; j++) foreach (contexts[i]) kg_collect(jobs[4 * j + i], StOk, 8 * 60000, rec);

    // round robin from the context after the last one admitted
    if (kg_records.size() - first != 8)
      fail($sformatf("%0d record writes for 8 jobs", kg_records.size() - first));
    else
      for (int r = 0; r < 8; r++)
        if (kg_records[first+r].addr != jobs[r].cpl_addr)
          fail($sformatf("record %0d written to 0x%08h, expected context %0d slot %0d at 0x%08h",
                         r, kg_records[first+r].addr, jobs[r].ctx, jobs[r].slot,
                         jobs[r].cpl_addr));
    foreach (contexts[i]) kg_expect_ctx(contexts[i], 1'b1, 1'b0, StOk, 2, "back to back");
    kg_expect_idle(500, "after the last job");
  endtask

  // random backpressure on every channel, entropy gaps and a long entropy stall in the sweep
  task automatic test_kg_backpressure();
    kg_job_t job;
    kg_record_t rec;
    int unsigned stall_before;
    kg_load_all();
    cycle_budget = 2 * 300000;
    kg_jobs_expected = 2;
    u_mem.cfg.backpressure(60);
    u_axil.ready_pct = 60;
    u_axil.order = 3;
    u_entropy.cfg.valid_pct = 40;
    reg_write(RegReseedLimit, 32'd32);

    for (int round = 0; round < 2; round++) begin
      int unsigned ctx;
      ctx = round == 0 ? 3 : 11;
      kg_open(ctx);
      stall_before = kg_sweep_stall;
      // the second ek starts 24 bytes before a 4 KB page
      kg_post(ctx, round == 0 ? "kg_param_hqc1" : "kg_param_hqc1w", job, 1'b1,
              round == 0 ? 0 : 64'hFE8);
      fork
        begin
          kg_wait_sweep(400 + 300 * round, 200000);
          u_entropy.cfg.valid_pct = 0;
          repeat (3000) @(posedge clk);
          u_entropy.cfg.valid_pct = 40;
        end
        kg_collect(job, StOk, 300000, rec);
      join
      if (kg_sweep_stall - stall_before < 100)
        fail($sformatf("the entropy stall in the sweep met only %0d waiting cycles",
                       kg_sweep_stall - stall_before));
      $display("round %0d: %0d cycles of the sweep waited for entropy", round,
               kg_sweep_stall - stall_before);
    end
  endtask

  // reseeds falling due in the middle of the job
  task automatic test_kg_reseed();
    kg_job_t job;
    kg_record_t rec;
    int unsigned words;
    int unsigned in_sweep;
    kg_load_all();
    cycle_budget = 3 * 250000;
    kg_jobs_expected = 3;
    kg_open(6);

    // no reseed within the job
    reg_write(RegReseedLimit, 32'd0);
    kg_post(6, "kg_param_hqc1", job);
    kg_collect(job, StOk, 250000, rec);
    words = rec.entropy_end - rec.entropy_start;
    if (words != 42) fail($sformatf("RESEED_LIMIT 0: %0d entropy words, expected 42", words));

    // a short limit, changed while the job runs, which keeps its snapshot
    for (int round = 0; round < 2; round++) begin
      reg_write(RegReseedLimit, round == 0 ? 32'd16 : 32'd5);
      u_entropy.cfg.valid_pct = round == 0 ? 100 : 50;
      kg_post(6, round == 0 ? "kg_param_hqc1w" : "kg_param_hqc1", job);
      kg_wait_sweep(10, 200000);
      reg_write(RegReseedLimit, 32'd0);
      kg_collect(job, StOk, 250000, rec);
      words = rec.entropy_end - rec.entropy_start;
      in_sweep = 0;
      for (int unsigned i = rec.entropy_start; i < rec.entropy_end; i++)
        if (kg_entropy_cycle[i] > rec.sweep_first && kg_entropy_cycle[i] < rec.sweep_last)
          in_sweep++;
      $display("limit %0d: %0d entropy words, %0d inside the sweep", round == 0 ? 16 : 5, words,
               in_sweep);
      if (words < 42 + 24 || (words - 42) % 24 != 0)
        fail($sformatf("%0d entropy words, expected 42 and whole reseeds of 24", words));
      if (in_sweep < 24) fail("no reseed taken inside the multiplier sweep");
    end
  endtask

  // error responses on a write of the job, then a job on another context
  task automatic test_kg_bus_err(input bit drain);
    kg_job_t job;
    kg_record_t rec;
    int unsigned drained;
    kg_load_all();
    cycle_budget = 4 * 200000;
    kg_jobs_expected = 4;
    kg_open(2);
    kg_open(7);

    for (int round = 0; round < 2; round++) begin
      kg_post(2, "kg_param_hqc1", job, 1'b0);
      // SLVERR on a word of s, then DECERR on the share-1 dk buffer
      u_mem.cfg.err_resp = round == 0 ? RespSlvErr : RespDecErr;
      u_mem.cfg.err_lo = round == 0 ? job.ek + 32 + 8 * 100 : job.dk1 + 8;
      u_mem.cfg.err_hi = u_mem.cfg.err_lo + 8;
      kg_write_error = 0;
      doorbell(2);
      kg_collect(job, StBus, 200000, rec);
      if (kg_write_error == 0) fail("no error response seen on the write channel");

      // the command that met the error runs to its end and no later step writes: after an
      // error on s no dk burst may follow, after an error on dk share 1 no burst leaves that buffer
      if (drain && kg_write_error != 0) begin
        drained = 0;
        foreach (kg_aw_addr[i]) begin
          if (kg_aw_cycle[i] > kg_write_error && !kg_is_cpl_slot(kg_aw_addr[i])) begin
            drained++;
            if (round == 0 && kg_aw_addr[i] >= job.dk0 && kg_aw_addr[i] < job.dk0 + 96)
              fail($sformatf("dk share 0 burst at 0x%0h after the bus error", kg_aw_addr[i]));
            if (round == 0 && kg_aw_addr[i] >= job.dk1 && kg_aw_addr[i] < job.dk1 + 96)
              fail($sformatf("dk share 1 burst at 0x%0h after the bus error", kg_aw_addr[i]));
            if (round == 1 && !(kg_aw_addr[i] >= job.dk1 && kg_aw_addr[i] < job.dk1 + 96))
              fail($sformatf("burst at 0x%0h outside the failing buffer after the bus error",
                             kg_aw_addr[i]));
          end
        end
        $display("bus error round %0d: error response in cycle %0d, %0d bursts of the same command after it",
                 round, kg_write_error, drained);
      end
      u_mem.cfg.err_lo = 0;
      u_mem.cfg.err_hi = 0;
      kg_expect_ctx(2, 1'b1, 1'b0, StBus, round + 1, "after BUS");
      reg_write(ctx_reg(2, CtxIrq), 32'h1);
      kg_expect_idle(300, "after BUS");

      kg_post(7, round == 0 ? "kg_param_hqc1w" : "kg_param_hqc1", job);
      kg_collect(job, StOk, 200000, rec);
      reg_write(ctx_reg(7, CtxIrq), 32'h1);
    end
  endtask

  // abort in the sweep, the pending descriptor stays until the context is enabled again
  task automatic test_kg_abort();
    kg_job_t job;
    kg_job_t held;
    kg_record_t rec;
    kg_load_all();
    cycle_budget = 4 * 200000 + 50000;
    kg_jobs_expected = 4;
    kg_open(4);
    kg_open(9);

    kg_post(4, "kg_param_hqc1", job);
    kg_post(4, "kg_param_hqc1w", held);
    kg_wait_sweep(800, 200000);
    reg_expect(RegStatus, 32'h0000_0404, 32'h0000_0F0C, "STATUS in the sweep");
    reg_expect(ctx_reg(4, CtxStatus), 32'h3, 32'hB, "context STATUS in the sweep");
    reg_write(kg_ctrl(4), KgCtrlAbort);
    kg_collect(job, StAbort, 100000, rec);
    kg_expect_ctx(4, 1'b0, 1'b1, StAbort, 1, "after ABORT");
    expect_quiet(4, 3000, "aborted context");
    kg_expect_idle(300, "after ABORT");

    kg_post(9, "kg_param_hqc1w", job);
    kg_collect(job, StOk, 200000, rec);

    reg_write(kg_ctrl(4), KgCtrlEnable);
    kg_collect(held, StOk, 200000, rec);
    kg_expect_ctx(4, 1'b1, 1'b0, StOk, 2, "held descriptor");

    // abort during the reseed, written together with ENABLE, which still ends cleared
    kg_post(4, "kg_param_hqc1", job);
    while (kg_entropy.size() < kg_entropy_mark + 8) @(posedge clk);
    reg_write(kg_ctrl(4), KgCtrlAbort | KgCtrlEnable);
    kg_collect(job, StAbort, 100000, rec);
    kg_expect_ctx(4, 1'b0, 1'b0, StAbort, 3, "after ABORT with ENABLE");
    kg_expect_idle(300, "after the second ABORT");
  endtask

  // raise the alarm between clock edges and wait until irq_o shows it
  task automatic kg_raise_alarm(output longint unsigned raised, output longint unsigned seen);
    #3;
    alarm = 1'b1;
    raised = cycle;
    while (irq !== 1'b1 && cycle - raised < 20) @(posedge clk);
    seen = cycle;
    if (seen - raised > 6) fail($sformatf("irq_o high %0d cycles after the alarm", seen - raised));
  endtask

  // beats offered after the alarm was seen and before the record carry no data
  function automatic int unsigned kg_drained(input longint unsigned raised,
                                             input longint unsigned seen,
                                             input longint unsigned record);
    int unsigned zero_beats;
    zero_beats = 0;
    foreach (kg_wbeats[i]) begin
      if (kg_wbeats[i].taken > raised && kg_wbeats[i].taken < record) begin
        if (kg_wbeats[i].strb == 0 && kg_wbeats[i].data == 0) zero_beats++;
        else if (kg_wbeats[i].offered > seen + 2)
          fail($sformatf("write beat with data offered in cycle %0d, the stop came in cycle %0d",
                         kg_wbeats[i].offered, raised));
      end
    end
    return zero_beats;
  endfunction

  // alarm in the sweep and in the output writes, record once the input is low, admission only
  // after ALARM_CLEAR
  task automatic test_kg_alarm();
    kg_job_t job;
    kg_record_t rec;
    longint unsigned raised;
    longint unsigned seen;
    int unsigned record_count;
    int unsigned zeroize_cs;
    int unsigned drained;
    kg_load_all();
    cycle_budget = 4 * 200000 + 100000;
    kg_jobs_expected = 4;
    kg_open(1);
    kg_open(6);

    for (int round = 0; round < 2; round++) begin
      kg_post(1, "kg_param_hqc1", job);
      if (round == 0) kg_wait_sweep(1000, 200000);
      else begin
        // slow write acceptance keeps the first output burst in flight
        u_mem.cfg.w_ready_pct = 30;
        while (!(m_axi_awvalid && m_axi_awready && m_axi_awaddr >= job.ek
                 && m_axi_awaddr < job.dk1 + job.dk_len && m_axi_awlen >= 7))
          @(posedge clk);
      end
      kg_raise_alarm(raised, seen);
      record_count = kg_records.size();

      // zeroization while the input stays high, and no record yet
      zeroize_cs = 0;
      repeat (4000) begin
        @(posedge clk);
`ifndef DPK_NETLIST
        if (dut.ram_any_cs === 1'b1) zeroize_cs++;
`endif
      end
      if (zeroize_cs == 0) fail("no RAM chip select during the alarm, RAMs not zeroized");
      reg_expect(RegStatus, 32'h3, 32'h3, "STATUS with the alarm input high");
      reg_expect(RegIrqStatus, 32'h1_0000, 32'h1_0000, "IRQ_STATUS with the alarm input high");
      if (kg_records.size() != record_count) fail("record written while the alarm input is high");
      reg_expect(ctx_reg(1, CtxCplTail), round, 32'hFFFF, "CPL_TAIL with the alarm input high");

      #3;
      alarm = 1'b0;
      u_mem.cfg.w_ready_pct = 100;
      kg_collect(job, StAlarm, 50000, rec);
      drained = kg_drained(raised, seen, rec.cycle);
      $display("alarm round %0d: irq_o %0d cycles after the rise, %0d drained beats", round,
               seen - raised, drained);
      if (round == 1 && drained == 0) fail("the alarm met no write burst in flight");
      reg_expect(RegStatus, 32'h1, 32'h3, "STATUS after the alarm input fell");
      if (irq !== 1'b1) fail("irq_o fell before ALARM_CLEAR");
      kg_expect_ctx(1, 1'b1, 1'b0, StAlarm, round + 1, "after ALARM");
      kg_expect_idle(300, "after ALARM");

      // admission waits for ALARM_CLEAR
      kg_post(6, "kg_param_hqc1w", job);
      expect_quiet(6, 3000, "admission with the alarm latched");
      reg_expect(ctx_reg(6, CtxDescHead), round, 32'hFFFF, "DESC_HEAD with the alarm latched");
      reg_expect(RegStatus, 32'h0, 32'h4, "BUSY with the alarm latched");
      reg_write(RegAlarmClear, 32'h1);
      kg_collect(job, StOk, 200000, rec);
      reg_expect(RegStatus, 32'h0, 32'h3, "STATUS after ALARM_CLEAR");
      reg_expect(RegIrqStatus, 32'h0, 32'h1_0000, "IRQ_STATUS after ALARM_CLEAR");
      if (irq !== 1'b0) fail("irq_o high after ALARM_CLEAR");
    end
  endtask

  // reset in the middle of a job, an access in the first cycle after it, then a clean job
  task automatic test_kg_reset();
    kg_job_t job;
    kg_record_t rec;
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned records;
    string counts;
    kg_load_all();
    cycle_budget = 3 * 200000;
    kg_jobs_expected = 1;

    for (int round = 0; round < 2; round++) begin
      u_mem.cfg.backpressure(70);
      kg_open(0);
      kg_post(0, "kg_param_hqc1", job);
      if (round == 0) kg_wait_sweep(1500, 200000);
      else begin
        while (kg_entropy.size() == kg_entropy_mark) @(posedge clk);
        repeat (5) @(posedge clk);
      end
      records = kg_records.size();
      if (round == 0 && kg_secret_words(counts) == 0)
        fail("no secret RAM word nonzero in the sweep before the reset");

      reset_enter();
      repeat (4 + 3 * round) @(negedge clk);
      reset_leave();
      if (round == 0) begin
        u_axil.read32(RegId, data, resp, 1'b1);
        if (resp !== RespOkay || data !== BlockId)
          fail($sformatf("read in the first cycle after reset: resp %b data 0x%08h", resp, data));
      end else begin
        u_axil.write32(RegReseedLimit, 32'h0000_0123, resp, 4'hF, 1'b1);
        if (resp !== RespOkay) fail($sformatf("write in the first cycle after reset: resp %b", resp));
        reg_expect(RegReseedLimit, 32'h123, '1, "RESEED_LIMIT written in the first cycle");
        reg_write(RegReseedLimit, ResetReseedLimit);
      end

      // registers at their reset values, nothing of the lost job left
      u_mem.cfg.zero_wait();
      reg_poll(RegStatus, 32'h8, 32'h0, 50000, "zeroization after reset");
      kg_expect_zero($sformatf("after the zeroization of reset round %0d", round));
      reg_expect(RegStatus, 32'h0, 32'hF0F, "STATUS after reset");
      reg_expect(ctx_reg(0, CtxCtrl), 32'h0, '1, "CTRL after reset");
      reg_expect(ctx_reg(0, CtxDescHead), 32'h0, '1, "DESC_HEAD after reset");
      reg_expect(ctx_reg(0, CtxCplTail), 32'h0, '1, "CPL_TAIL after reset");
      reg_expect(ctx_reg(0, CtxStatus), 32'h4, '1, "context STATUS after reset");
      if (round == 0) reg_expect(RegReseedLimit, ResetReseedLimit, '1, "RESEED_LIMIT after reset");
      if (kg_records.size() != records) fail("record written for the job cut by reset");
      kg_expect_idle(300, "after reset");
    end

    kg_open(0);
    kg_post(0, "kg_param_hqc1w", job);
    kg_collect(job, StOk, 200000, rec);
  endtask

  // the same secrets under other mask words give the same outputs and fresh seed_dk shares
  task automatic test_kg_masks();
    kg_job_t jobs[2];
    kg_record_t rec;
    logic [63:0] secrets[18];
    int unsigned share_changes;
    kg_load_all();
    cycle_budget = 2 * 100000 + 50000;
    kg_jobs_expected = 2;
    foreach (secrets[j]) secrets[j] = mix64({$urandom, $urandom});
    kg_open(8);
    reg_write(RegReseedLimit, 32'd0);

    for (int round = 0; round < 2; round++) begin
      if (kg_script.size() != 0) fail("scripted entropy left over from the last job");
      for (int i = 0; i < 24; i++) kg_script.push_back(mix64({$urandom, $urandom}));
      foreach (secrets[j]) kg_script.push_back(secrets[j]);
      kg_post(8, "kg_param_hqc1", jobs[round]);
      kg_collect(jobs[round], StOk, 100000, rec);
      if (rec.entropy_end - rec.entropy_start != 42)
        fail($sformatf("job took %0d entropy words, expected 42", rec.entropy_end - rec.entropy_start));
    end

    // the bytes past the buffer in its last word keep each buffer's own prefill
    for (int unsigned i = 0; i < jobs[0].ek_len; i++) begin
      if (u_mem.store.read8(jobs[1].ek + i) != u_mem.store.read8(jobs[0].ek + i)) begin
        fail($sformatf("ek byte %0d changed with the mask words", i));
        break;
      end
    end
    share_changes = 0;
    for (int i = 0; i < DkBytes / 8; i++) begin
      logic [63:0] share[2];
      logic [63:0] value[2];
      for (int r = 0; r < 2; r++) begin
        share[r] = u_mem.store.read64(jobs[r].dk0 + 8 * i);
        value[r] = share[r] ^ u_mem.store.read64(jobs[r].dk1 + 8 * i);
      end
      if (value[0] != value[1]) fail($sformatf("dk word %0d changed with the mask words", i));
      if (i < 4 && share[0] != share[1]) share_changes++;
      if (i >= 4 && share[0] != share[1])
        fail($sformatf("dk word %0d share differs, it must be the entropy word itself", i));
    end
    if (share_changes != 4)
      fail($sformatf("%0d of 4 seed_dk share words changed with the mask words", share_changes));
  endtask

  // seeds of 21 bytes and a salt of 11, every field at an odd offset and ending inside a word,
  // fields in another order than the default, every domain byte first
  function automatic logic [3:0][63:0] kg_stress_layout(input int unsigned n, input int unsigned l);
    logic [3:0][63:0] w;
    int unsigned s;
    int unsigned v;
    s = (n + 7) / 8;
    v = l / 8;
    w[0] = {14'd0, 1'b1, 1'b1, 16'hA063, 16'h8042, 16'h8001};
    w[1] = {3'd0, 5'd11, 2'd0, 6'd21, 16'(s + 31), 16'd3, 16'(3 + s + 5)};
    w[2] = {16'd77, 16'd1, 16'd24, 16'd52};
    w[3] = {16'(s + v + 26), 16'd5, 16'd19, 16'(19 + v + 1)};
    return w;
  endfunction

  // fields in shuffled order with random gaps, random orders and domain positions
  function automatic logic [3:0][63:0] kg_random_layout(input int unsigned n, input int unsigned l,
                                                       input int unsigned seed_bytes);
    logic [3:0][63:0] w;
    int unsigned gaps[7] = '{0, 0, 1, 3, 5, 7, 13};
    int unsigned length[8];
    int unsigned offset[8];
    int unsigned size[3];
    int unsigned fields[3][$];
    int unsigned codes[5];
    logic [15:0] order[3];
    int unsigned salt_bytes;
    salt_bytes = $urandom_range(16, 1);
    // fields 0 seed_ek, 1 s, 2 seed_dk, 3 sigma, 4 seed_KEM, 5 u, 6 v, 7 salt
    length = '{seed_bytes, (n + 7) / 8, seed_bytes, seed_bytes, seed_bytes, (n + 7) / 8, l / 8,
               salt_bytes};
    fields[0] = '{0, 1};
    fields[1] = '{2, 3, 4};
    fields[2] = '{5, 6, 7};
    foreach (fields[b]) begin
      int unsigned at;
      fields[b].shuffle();
      at = gaps[$urandom_range(6)];
      foreach (fields[b][i]) begin
        offset[fields[b][i]] = at;
        at += length[fields[b][i]] + gaps[$urandom_range(6)];
      end
      size[b] = at;
    end
    foreach (order[h]) begin
      int unsigned count;
      count = h == 0 ? 2 : (h == 1 ? 3 : 5);
      foreach (codes[i]) codes[i] = i;
      for (int i = count - 1; i > 0; i--) begin
        int unsigned j;
        int unsigned swap;
        j = $urandom_range(i);
        swap = codes[i];
        codes[i] = codes[j];
        codes[j] = swap;
      end
      order[h] = {1'($urandom_range(1)), 15'd0};
      for (int p = 0; p < count; p++) order[h][3*p+:3] = 3'(codes[p]);
    end
    w[0] = {14'd0, 1'($urandom_range(1)), 1'($urandom_range(1)), order[2], order[1], order[0]};
    w[1] = {3'd0, 5'(salt_bytes), 2'd0, 6'(seed_bytes), 16'(size[0]), 16'(offset[1]),
            16'(offset[0])};
    w[2] = {16'(size[1]), 16'(offset[4]), 16'(offset[3]), 16'(offset[2])};
    w[3] = {16'(size[2]), 16'(offset[7]), 16'(offset[6]), 16'(offset[5])};
    return w;
  endfunction

  task automatic kg_add_layout(input string set, input string name,
                               input int unsigned seed_bytes = 0);
    kg_param[name] = kg_param[set];
    if (seed_bytes == 0)
      kg_param[name].layout = kg_stress_layout(kg_param[set].n, kg_param[set].l);
    else
      kg_param[name].layout = kg_random_layout(kg_param[set].n, kg_param[set].l, seed_bytes);
    kg_param_block[name] = param_block(kg_param[name]);
    $display("%s: layout words %016h %016h %016h %016h", name, kg_param[name].layout[0],
             kg_param[name].layout[1], kg_param[name].layout[2], kg_param[name].layout[3]);
  endtask

  // key generation at the default layout, at the stress layout and at random layouts of the
  // seed, one with 1-byte seeds, every byte of the buffers compared, the gap bytes with their
  // prefill
  task automatic test_kg_layout();
    string sets[5] = '{"kg_param_hqc1", "kg_param_hqc1_stress", "kg_param_hqc3w_stress",
                       "kg_param_hqc1w_seed1", "kg_param_hqc1_random"};
    kg_job_t job;
    kg_record_t rec;
    kg_load_all();
    kg_add_layout("kg_param_hqc1", "kg_param_hqc1_stress");
    kg_add_layout("kg_param_hqc3w", "kg_param_hqc3w_stress");
    kg_add_layout("kg_param_hqc1w", "kg_param_hqc1w_seed1", 1);
    kg_add_layout("kg_param_hqc1", "kg_param_hqc1_random", $urandom_range(32, 1));
    cycle_budget = 100000 + 5 * KgJobBudget;
    kg_jobs_expected = 5;
    kg_check_gaps = 1'b1;
    u_mem.cfg.backpressure(70);
    foreach (sets[i]) begin
      kg_open(5 + i);
      kg_post(5 + i, sets[i], job);
      kg_collect(job, StOk, KgJobBudget, rec);
      kg_expect_ctx(5 + i, 1'b1, 1'b0, StOk, 1, sets[i]);
    end
    kg_expect_idle(500, "after the last job");
  endtask
