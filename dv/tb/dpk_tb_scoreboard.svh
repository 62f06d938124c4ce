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
  int unsigned kg_fill = 0;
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

  task automatic kg_open(input int unsigned ctx, input int unsigned size = 8);
    ctx_open(ctx, size, size);
    kg_write_ranges.push_back('{fw_cpl_base[ctx], fw_cpl_base[ctx] + 16 * size, 0});
    kg_read_ranges.push_back('{fw_desc_base[ctx], fw_desc_base[ctx] + 128 * size, 0});
  endtask

  function automatic logic [63:0] kg_fill_word(int unsigned index);
    return mix64(64'hF111_0000_0000_0000 + 64'(index));
  endfunction

  // whole words over the buffer, the first fill index returned
  function automatic int unsigned kg_prefill(longint unsigned addr, int unsigned bytes);
    int unsigned first;
    first = kg_fill;
    for (int unsigned i = 0; i < span_of(bytes) / 8; i++) begin
      u_mem.store.write64(addr + 8 * i, kg_fill_word(kg_fill));
      kg_fill++;
    end
    return first;
  endfunction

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

  // completion of the context's next record, checked against the job
  task automatic kg_collect(inout kg_job_t job, input int unsigned status,
                            input int unsigned budget, output kg_record_t rec);
    dpk_tb_cpl_t cpl;
    int index;
    job.cpl_addr = fw_cpl_base[job.ctx] + 16 * fw_cpl_head[job.ctx];
    wait_cpl(job.ctx, cpl, budget);
    expect_cpl(cpl, job.ctx, job.desc[0][63:32], status, OpKeygen, job.slot,
               $sformatf("%s job on context %0d slot %0d", job.set, job.ctx, job.slot));
    index = kg_find_record(job.cpl_addr);
    if (index < 0) begin
`ifndef DPK_NETLIST
      fail($sformatf("no record write to 0x%08h seen, %0d entropy words taken, sweep %s, unit enables %b",
                     job.cpl_addr, kg_entropy.size() - kg_entropy_mark,
                     kg_sweep_first == 0 ? "not started" : "started", dut.seq_all_unit_en));
`else
      fail($sformatf("no record write to 0x%08h seen, %0d entropy words taken", job.cpl_addr,
                     kg_entropy.size() - kg_entropy_mark));
`endif
      rec = '{default: 0};
      return;
    end
    rec = kg_records[index];
    kg_expect_zero_checked(job.cpl_addr);
    $display("%s: context %0d slot %0d status %s, %0d cycles, %0d entropy words", job.set,
             job.ctx, job.slot, status_name(cpl.status), cpl.cycles,
             rec.entropy_end - rec.entropy_start);
    // the count runs from admission, after the doorbell, to the stop, before the record
    if (cpl.cycles >= rec.cycle - job.posted)
      fail($sformatf("record counts %0d cycles, %0d passed from the doorbell to the record",
                     cpl.cycles, rec.cycle - job.posted));
`ifndef DPK_NETLIST
    if (status == StOk && cpl.cycles < rec.sweep_last - rec.sweep_first)
      fail($sformatf("record counts %0d cycles, the sweep alone took %0d", cpl.cycles,
                     rec.sweep_last - rec.sweep_first));
    if (status == StOk && rec.sweep_first == 0) fail("no multiplier sweep seen in the job");
`endif
    if (status == StOk) begin
      kg_score(job, cpl, rec);
      kg_dump(job, rec);
    end
    kg_jobs_checked++;
  endtask

  // outputs against the reference model, every byte of the buffers: the model's value where it
  // writes, the prefill everywhere else
  task automatic kg_score(input kg_job_t job, input dpk_tb_cpl_t cpl, input kg_record_t rec);
`ifdef DPK_MODEL
    longint unsigned desc_words[16];
    longint unsigned param_words[16];
    longint unsigned image_addr[];
    longint unsigned image_data[];
    longint unsigned entropy[];
    longint unsigned write_addr[];
    longint unsigned write_data[];
    int unsigned write_strb[];
    longint unsigned cpl_words[2];
    longint unsigned key_words[8];
    int unsigned write_count;
    int unsigned key_count;
    int unsigned ek_span;
    int unsigned dk_span;
    int unsigned seed_bytes;
    int unsigned draw_words;
    int unsigned errors;
    logic [7:0] ek_model[];
    logic [7:0] dk_model[];
    bit ek_set[];
    bit dk_set[];
    int result;
    foreach (desc_words[i]) desc_words[i] = job.desc[i];
    foreach (param_words[i]) param_words[i] = job.param[i];
    image_addr = new[0];
    image_data = new[0];
    entropy = new[rec.entropy_end - rec.entropy_start];
    foreach (entropy[i]) entropy[i] = kg_entropy[rec.entropy_start + i];
    write_addr = new[4096];
    write_data = new[4096];
    write_strb = new[4096];
    dpk_model_setup(job.slot, 32'(region(job.ctx)), 32'(region(job.ctx) + RegionBytes),
                    kg_entropy_cutoff);
    result = dpk_model_run_job(job.ctx, desc_words, param_words, image_addr, image_data, entropy,
                               write_addr, write_data, write_strb, write_count, cpl_words,
                               key_words, key_count);
    if (result != 0) begin
      fail($sformatf("reference model returned %0d on %0d entropy words", result, entropy.size()));
      return;
    end
    if (cpl_words[0] != cpl.w0)
      fail($sformatf("record word 0 is 0x%016h, model 0x%016h", cpl.w0, cpl_words[0]));
    if (cpl_words[1][63:32] != cpl.w1[63:32])
      fail($sformatf("record word 1 is 0x%016h, model 0x%016h", cpl.w1, cpl_words[1]));
    if (key_count != 0) fail("model delivered a key for key generation");

    ek_span = span_of(job.ek_len);
    dk_span = span_of(job.dk_len);
    ek_model = new[ek_span];
    dk_model = new[dk_span];
    ek_set = new[ek_span];
    dk_set = new[dk_span];
    for (int unsigned i = 0; i < write_count; i++) begin
      longint unsigned addr;
      addr = write_addr[i];
      for (int b = 0; b < 8; b++) begin
        if (!write_strb[i][b]) continue;
        if (addr >= job.ek && addr + b < job.ek + ek_span) begin
          ek_model[addr+b-job.ek] = write_data[i][8*b+:8];
          ek_set[addr+b-job.ek] = 1'b1;
        end else if (addr >= job.dk0 && addr + b < job.dk0 + dk_span) begin
          dk_model[addr+b-job.dk0] = write_data[i][8*b+:8];
          dk_set[addr+b-job.dk0] = 1'b1;
        end else begin
          fail($sformatf("model wrote 0x%08h outside the job's buffers", addr + b));
        end
      end
    end

    begin
      int unsigned ek_count;
      int unsigned dk_count;
      ek_count = 0;
      dk_count = 0;
      foreach (ek_set[a]) ek_count += ek_set[a];
      foreach (dk_set[a]) dk_count += dk_set[a];
      if (ek_count != job.param[13][53:48] + (job.n + 7) / 8 || dk_count != 3 * job.param[13][53:48])
        fail($sformatf("model gave %0d ek and %0d dk bytes for the fields", ek_count, dk_count));
    end

    // ek, the first few differing bytes reported
    errors = 0;
    for (int unsigned a = 0; a < ek_span; a++) begin
      logic [7:0] got;
      logic [7:0] want;
      logic [63:0] fill;
      fill = kg_fill_word(job.ek_fill + a / 8);
      got = u_mem.store.read8(job.ek + a);
      want = ek_set[a] ? ek_model[a] : fill[8*(a%8)+:8];
      if (got !== want && (ek_set[a] || kg_check_gaps)) begin
        errors++;
        if (errors <= 4)
          fail($sformatf("ek byte %0d is 0x%02h, %s 0x%02h", a, got,
                         ek_set[a] ? "model" : "untouched fill", want));
      end
    end
    if (errors > 4) fail($sformatf("%0d ek bytes differ in all", errors));

    // dk, recombined where the model writes, each share its own fill elsewhere
    errors = 0;
    for (int unsigned a = 0; a < dk_span; a++) begin
      logic [7:0] share0;
      logic [7:0] share1;
      logic [63:0] fill0;
      logic [63:0] fill1;
      fill0 = kg_fill_word(job.dk0_fill + a / 8);
      fill1 = kg_fill_word(job.dk1_fill + a / 8);
      share0 = u_mem.store.read8(job.dk0 + a);
      share1 = u_mem.store.read8(job.dk1 + a);
      if (dk_set[a] ? (share0 ^ share1) !== dk_model[a]
                    : kg_check_gaps && (share0 !== fill0[8*(a%8)+:8]
                                        || share1 !== fill1[8*(a%8)+:8])) begin
        errors++;
        if (errors <= 4)
          fail($sformatf("dk byte %0d shares 0x%02h 0x%02h, %s", a, share0, share1,
                         dk_set[a] ? $sformatf("model 0x%02h recombined", dk_model[a])
                                   : "expected untouched fill"));
      end
    end
    if (errors > 4) fail($sformatf("%0d dk bytes differ in all", errors));

    // seed_KEM and sigma recombine to the entropy draws, each share written masked
    seed_bytes = job.param[13][53:48];
    draw_words = (seed_bytes + 7) / 8;
    if (entropy.size() >= 24 + 4 * draw_words + 2) begin
      for (int unsigned j = 0; j < seed_bytes; j++) begin
        logic [63:0] kem_word;
        logic [63:0] sigma_word;
        longint unsigned kem_at;
        longint unsigned sigma_at;
        kem_word = entropy[24 + j / 8] ^ entropy[25 + draw_words + j / 8];
        sigma_word = entropy[25 + 2 * draw_words + j / 8] ^ entropy[26 + 3 * draw_words + j / 8];
        kem_at = job.param[14][47:32] + j;
        sigma_at = job.param[14][31:16] + j;
        if ((u_mem.store.read8(job.dk0 + kem_at) ^ u_mem.store.read8(job.dk1 + kem_at))
            != kem_word[8*(j%8)+:8])
          fail($sformatf("seed_KEM byte %0d does not recombine to the entropy draw", j));
        if ((u_mem.store.read8(job.dk0 + sigma_at) ^ u_mem.store.read8(job.dk1 + sigma_at))
            != sigma_word[8*(j%8)+:8])
          fail($sformatf("sigma byte %0d does not recombine to the entropy draw", j));
      end
    end else fail($sformatf("%0d entropy words, the draws need %0d", entropy.size(),
                            24 + 4 * draw_words + 2));
    for (int unsigned w = 0; w < dk_span / 8; w++) begin
      logic [63:0] share0;
      logic [63:0] share1;
      bit full;
      full = 1'b1;
      for (int b = 0; b < 8; b++) full &= dk_set[8*w+b];
      if (!full) continue;
      share0 = u_mem.store.read64(job.dk0 + 8 * w);
      share1 = u_mem.store.read64(job.dk1 + 8 * w);
      if (share0 == share1 || share0 == (share0 ^ share1) || share1 == (share0 ^ share1))
        fail($sformatf("dk word %0d written unmasked (0x%016h, 0x%016h)", w, share0, share1));
    end
`else
    fail("built without the reference model, outputs cannot be checked");
`endif
  endtask

  // job inputs and outputs for the hash check outside the simulator
  int kg_dump_fd = 0;

  task automatic kg_dump(input kg_job_t job, input kg_record_t rec);
    string file;
    if (kg_dump_fd == 0) begin
      if (!$value$plusargs("dump=%s", file)) return;
      kg_dump_fd = $fopen(file, "w");
      if (kg_dump_fd == 0) $fatal(1, "cannot write %s", file);
    end
    $fwrite(kg_dump_fd, "job %s %0d %0d\n", job.set, job.ctx, job.slot);
    for (int i = 0; i < 16; i++) $fwrite(kg_dump_fd, "param %016h\n", job.param[i]);
    for (int unsigned i = rec.entropy_start; i < rec.entropy_end; i++)
      $fwrite(kg_dump_fd, "entropy %016h\n", kg_entropy[i]);
    for (int unsigned i = 0; i < span_of(job.ek_len) / 8; i++)
      $fwrite(kg_dump_fd, "ek %016h\n", u_mem.store.read64(job.ek + 8 * i));
    for (int unsigned i = 0; i < span_of(job.dk_len) / 8; i++)
      $fwrite(kg_dump_fd, "dk %016h %016h\n", u_mem.store.read64(job.dk0 + 8 * i),
              u_mem.store.read64(job.dk1 + 8 * i));
    $fflush(kg_dump_fd);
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
