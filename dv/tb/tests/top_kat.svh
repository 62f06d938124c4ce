  // buffers of the known-answer jobs, four banks in the context's region
  localparam longint unsigned KatOffEk = 64'h6000;
  localparam longint unsigned KatEkStride = 64'h0900;
  localparam longint unsigned KatOffDk0 = 64'h2000;
  localparam longint unsigned KatOffDk1 = 64'h2800;
  localparam longint unsigned KatDkStride = 64'h0100;
  localparam longint unsigned KatOffCt = 64'h8400;
  localparam longint unsigned KatCtStride = 64'h1200;
  localparam longint unsigned KatOffKey0 = 64'hD000;
  localparam longint unsigned KatOffKey1 = 64'hD200;
  localparam longint unsigned KatOffShare0 = 64'hD400;
  localparam longint unsigned KatOffShare1 = 64'hD600;
  localparam longint unsigned KatOffPublic = 64'hD800;
  localparam longint unsigned KatSmallStride = 64'h0040;
  localparam int unsigned KatJobBudget = 400000;

  typedef struct {
    sb_job_t check;
    int unsigned ctx;
    int unsigned desc_index;
    longint unsigned posted;
    longint unsigned cpl_addr;
    dpk_tb_cpl_t cpl;
  } kat_job_t;

  dpk_tb_param_t kat_std;
  dpk_tb_block_t kat_std_block;

  // the standard's HQC-1 block, against the values of the specification's table
  task automatic kat_load_std();
    logic [63:0] w;
    load_cases();
    load_param("kg_param_hqc1_std.hex", kat_std, kat_std_block);
    w = kat_std_block[13];
    if (kat_std.n != 17669 || kat_std.omega != 66 || kat_std.omega_r != 75 || kat_std.l != 17664
        || kat_std.n_mu != 949 || kat_std.threshold != 16767881 || kat_std.n1 != 46
        || kat_std.k != 16 || kat_std.delta != 15 || kat_std.rm_dup != 3
        || kat_std.field_poly != 'h1D || kat_std.gen_poly != param_hqc1.gen_poly
        || kat_std.dom_g != 0 || kat_std.dom_h != 1 || kat_std.dom_i != 2 || kat_std.dom_j != 3
        || kat_std.dom_xof != 1 || kat_std.hash_sha3 != 5'h0F || kat_std.hash_rate72 != 5'h05
        || !kat_std.ks_std || !kat_std.fw_be || !kat_std.fw_chunk || !kat_std.fwr_pad
        || kat_std.sigma_bytes != 16 || w[53:48] != 32 || w[60:56] != 16
        || kat_std_block[12] != 64'h0000_4688_0088_0008
        || w[15:0] != 0 || w[31:16] != 32 || w[47:32] != 2241
        || kat_std_block[14] != {16'd80, 16'd48, 16'd32, 16'd0}
        || kat_std_block[15] != {16'd4433, 16'd4417, 16'd2209, 16'd0})
      fail("kg_param_hqc1_std.hex does not hold the standard's HQC-1 block");
  endtask

  // one byte of a buffer in memory
  function automatic void kat_put_byte(longint unsigned addr, logic [7:0] value);
    u_mem.store.write64(addr & ~64'h7, 64'(value) << (8 * (addr % 8)), 8'(1) << (addr % 8));
  endfunction

  // byte j of a supplied value, the same for every run on one key
  function automatic logic [7:0] kat_value_byte(longint unsigned key, int unsigned j);
    logic [63:0] word;
    word = mix64(key ^ 64'(j / 8));
    return word[8*(j%8)+:8];
  endfunction

  // a value split into two shares at the same offset of two buffers, the masks drawn from mask
  function automatic void kat_put_shares(longint unsigned addr0, longint unsigned addr1,
                                         int unsigned offset, int unsigned bytes,
                                         longint unsigned key, longint unsigned mask);
    for (int unsigned j = 0; j < bytes; j++) begin
      logic [7:0] share0;
      share0 = kat_value_byte(mask, j);
      kat_put_byte(addr0 + offset + j, share0);
      kat_put_byte(addr1 + offset + j, share0 ^ kat_value_byte(key, j));
    end
  endfunction

  function automatic dpk_tb_desc_t kat_desc(int unsigned ctx, int unsigned opcode,
                                            int unsigned bank, int unsigned param_slot,
                                            int unsigned flags, int unsigned tag,
                                            int unsigned ek_bank = 0);
    dpk_tb_desc_t d;
    longint unsigned base;
    base = region(ctx);
    d.opcode = opcode;
    d.flags = flags;
    d.tag = tag;
    foreach (d.addr[i]) d.addr[i] = 0;
    d.addr[0] = base + OffParam + 128 * param_slot;
    case (opcode)
      OpKeygen: begin
        d.addr[1] = base + KatOffEk + KatEkStride * bank;
        d.addr[2] = base + KatOffDk0 + KatDkStride * bank;
        d.addr[3] = base + KatOffDk1 + KatDkStride * bank;
      end
      OpEncaps: begin
        d.addr[1] = base + KatOffEk + KatEkStride * ek_bank;
        if (flags[DescSuppliedBit]) begin
          d.addr[2] = base + KatOffShare0 + KatSmallStride * bank;
          d.addr[3] = base + KatOffShare1 + KatSmallStride * bank;
          d.addr[7] = base + KatOffPublic + KatSmallStride * bank;
        end
        d.addr[4] = base + KatOffCt + KatCtStride * bank;
        d.addr[5] = base + KatOffKey0 + KatSmallStride * bank;
        d.addr[6] = base + KatOffKey1 + KatSmallStride * bank;
      end
      default: begin
        d.addr[1] = base + KatOffEk + KatEkStride * ek_bank;
        d.addr[2] = base + KatOffDk0 + KatDkStride * ek_bank;
        d.addr[3] = base + KatOffDk1 + KatDkStride * ek_bank;
        d.addr[4] = base + KatOffCt + KatCtStride * ek_bank;
        d.addr[5] = base + KatOffKey0 + KatSmallStride * bank;
        d.addr[6] = base + KatOffKey1 + KatSmallStride * bank;
      end
    endcase
    return d;
  endfunction

  // supplied inputs of a descriptor: seed_KEM and, without ks_std, sigma in the dk share
  // buffers, or m in the two share buffers and the salt in the public one
  function automatic void kat_supply(input dpk_tb_desc_t d, input dpk_tb_block_t param,
                                     input longint unsigned key, input longint unsigned mask);
    if (d.opcode == OpKeygen) begin
      kat_put_shares(d.addr[2], d.addr[3], param[14][47:32], param[13][53:48], key, mask);
      if (!param[2][48])
        kat_put_shares(d.addr[2], d.addr[3], param[14][31:16], sigma_length(param),
                       key ^ 64'h5167_0000_0000_0000, mask ^ 64'h5167_0000_0000_0000);
    end else begin
      // the bytes past m and the salt in their words must be ignored, so they hold noise
      for (int unsigned j = 0; j < span_of(param[2][15:8]); j++) begin
        kat_put_byte(d.addr[2] + j, kat_value_byte(mask ^ 64'hFF, j));
        kat_put_byte(d.addr[3] + j, kat_value_byte(mask ^ 64'hFE, j));
      end
      for (int unsigned j = 0; j < span_of(param[13][60:56]); j++)
        kat_put_byte(d.addr[7] + j, kat_value_byte(mask ^ 64'hFD, j));
      kat_put_shares(d.addr[2], d.addr[3], 0, param[2][15:8], key, mask);
      for (int unsigned j = 0; j < param[13][60:56]; j++)
        kat_put_byte(d.addr[7] + j, kat_value_byte(key ^ 64'h5A17_0000_0000_0000, j));
    end
  endfunction

  // outputs prefilled, supplied inputs placed, the image taken before the job can change it
  task automatic kat_post(input int unsigned ctx, input dpk_tb_desc_t d, input dpk_tb_block_t param,
                          input int unsigned status, input string what, output kat_job_t job,
                          input longint unsigned key = 0, input longint unsigned mask = 0,
                          input bit ring = 1'b1);
    dpk_tb_block_t desc;
    int unsigned k_words;
    desc = desc_block(d);
    job.ctx = ctx;
    job.desc_index = fw_desc_tail[ctx];
    job.check = sb_model_job(ctx, desc, param, job.desc_index, status, what);
    if (d.opcode == OpKeygen) begin
      job.check.fill0[SbEk] = kg_prefill(d.addr[1], param[13][47:32]);
      job.check.fill0[SbDk] = kg_prefill(d.addr[2], param[14][63:48]);
      job.check.fill1[SbDk] = kg_prefill(d.addr[3], param[14][63:48]);
    end else begin
      if (d.opcode == OpEncaps) job.check.fill0[SbCt] = kg_prefill(d.addr[4], param[15][63:48]);
      u_mem.store.forget(d.addr[5], KeyBytes);
      u_mem.store.forget(d.addr[6], KeyBytes);
    end
    if (d.flags[DescSuppliedBit]) kat_supply(d, param, key, mask);

    // every word the job may read
    k_words = span_of(param[2][15:8]) / 8;
    case (d.opcode)
      OpKeygen: begin
        sb_image(job.check, d.addr[2], span_of(param[14][63:48]) / 8);
        sb_image(job.check, d.addr[3], span_of(param[14][63:48]) / 8);
      end
      OpEncaps: begin
        sb_image(job.check, d.addr[1], span_of(param[13][47:32]) / 8);
        if (d.flags[DescSuppliedBit]) begin
          sb_image(job.check, d.addr[2], k_words);
          sb_image(job.check, d.addr[3], k_words);
          sb_image(job.check, d.addr[7], span_of(param[13][60:56]) / 8);
        end
      end
      default: begin
        sb_image(job.check, d.addr[1], span_of(param[13][47:32]) / 8);
        sb_image(job.check, d.addr[2], span_of(param[14][63:48]) / 8);
        sb_image(job.check, d.addr[3], span_of(param[14][63:48]) / 8);
        sb_image(job.check, d.addr[4], span_of(param[15][63:48]) / 8);
      end
    endcase
    job.posted = cycle;
    post(ctx, desc, job.desc_index, ring);
  endtask

  // the first fetch of the job's descriptor slot after it was posted
  function automatic int kat_admission(input kat_job_t job);
    foreach (admissions[i])
      if (admissions[i].ctx == job.ctx && admissions[i].desc_index == job.desc_index
          && admissions[i].cycle >= job.posted)
        return i;
    return -1;
  endfunction

  // record of the context's next job, checked against the model where it ends OK; the RAMs and
  // the read buffers were checked when the record's write response came back
  task automatic kat_finish(inout kat_job_t job, input int unsigned budget = KatJobBudget);
    logic [31:0] data;
    longint unsigned start;
    int index;
    start = cycle;
    forever begin
      reg_read(ctx_reg(job.ctx, CtxCplTail), data);
      if (data[15:0] != 16'(fw_cpl_head[job.ctx])) break;
      if (cycle - start > budget) begin
        fail($sformatf("%s: no record within %0d cycles", job.check.what, budget));
        report_progress(job.ctx, bus_mark(), u_entropy.cfg.taken.size());
        return;
      end
      wait_cycles(8);
    end
    job.cpl_addr = fw_cpl_base[job.ctx] + 16 * fw_cpl_head[job.ctx];
    job.cpl = cpl_decode(u_mem.store.read64(job.cpl_addr), u_mem.store.read64(job.cpl_addr + 8));
    fw_cpl_head[job.ctx] = (fw_cpl_head[job.ctx] + 1) % fw_cpl_size[job.ctx];
    reg_write(ctx_reg(job.ctx, CtxCplHead), fw_cpl_head[job.ctx]);

    index = kat_admission(job);
    if (index < 0) begin
      fail($sformatf("%s: no descriptor fetch seen", job.check.what));
      job.check.use_model = 1'b0;
    end else begin
      job.check.key_first = admissions[index].key_mark;
      job.check.key_last = (index + 1 < admissions.size()) ? admissions[index+1].key_mark : -1;
      sb_entropy_taken(job.check, admissions[index].entropy_mark,
                       (index + 1 < admissions.size()) ? admissions[index+1].entropy_mark
                                                      : u_entropy.cfg.taken.size());
    end
    sb_check(job.check, job.cpl);
    kg_expect_zero_checked(job.cpl_addr);
    // a refused job leaves its descriptor and parameter words, which are public, in the read
    // buffers, because no drain follows it
    kg_expect_read_buffers_zero(job.cpl_addr, job.check.what,
                                !(job.check.status inside {StDesc, StParam, StWindow}));
  endtask

  // bytes of a buffer, or of two share buffers recombined
  function automatic void kat_bytes(input longint unsigned addr0, input longint unsigned addr1,
                                    input int unsigned offset, input int unsigned bytes,
                                    inout logic [7:0] out[$]);
    for (int unsigned j = offset; j < offset + bytes; j++)
      out.push_back(u_mem.store.read8(addr0 + j)
                    ^ (addr1 != 0 ? u_mem.store.read8(addr1 + j) : 8'h00));
  endfunction

  // ek, and the dk fields recombined, of a key generation
  function automatic void kat_keygen_result(input kat_job_t job, output logic [7:0] out[$]);
    dpk_tb_block_t p;
    dpk_tb_block_t d;
    p = job.check.param;
    d = job.check.desc;
    out.delete();
    kat_bytes(d[2], 0, 0, p[13][47:32], out);
    kat_bytes(d[3], d[4], p[14][15:0], p[13][53:48], out);
    kat_bytes(d[3], d[4], p[14][31:16], sigma_length(p), out);
    kat_bytes(d[3], d[4], p[14][47:32], p[13][53:48], out);
  endfunction

  // the ciphertext and K of an encapsulation
  function automatic void kat_encaps_result(input kat_job_t job, output logic [7:0] out[$]);
    out.delete();
    kat_bytes(job.check.desc[5], 0, 0, job.check.param[15][63:48], out);
    kat_bytes(job.check.desc[6], job.check.desc[7], 0, KeyBytes, out);
  endfunction

  function automatic void kat_expect_same(input logic [7:0] first[$], input logic [7:0] second[$],
                                          input string what);
    int unsigned differ;
    differ = 0;
    if (first.size() != second.size() || first.size() == 0) begin
      fail($sformatf("%s: %0d and %0d bytes to compare", what, first.size(), second.size()));
      return;
    end
    foreach (first[i]) if (first[i] !== second[i]) differ++;
    if (differ != 0) fail($sformatf("%s: %0d of %0d bytes differ", what, differ, first.size()));
  endfunction

  // a job's first reseed words, to show that two runs had different entropy
  function automatic logic [63:0] kat_first_entropy(input kat_job_t job);
    return job.check.entropy.size() != 0 ? job.check.entropy[0] : '0;
  endfunction

  task automatic kat_begin(input int unsigned budget);
    cycle_budget = budget;
    kat_load_std();
    fair_reset();
    admission_watch = 1'b1;
  endtask

  // Supplied key generations under the standard's block and a first-release block, and supplied
  // encapsulations on their keys, beside ordinary jobs of two other contexts. The standard's
  // supplied jobs run again on other masks and entropy and must give the same outputs, and a
  // decapsulation of the supplied ciphertext gives its K.
  task automatic test_kat_mix();
    int unsigned kat;
    int unsigned others[2];
    int unsigned ordinary[$];
    kat_job_t jobs[7];
    logic [7:0] first[$];
    logic [7:0] second[$];
    logic [255:0] key_encaps;
    logic [255:0] key_decaps;
    int unsigned flags;
    kat_begin(3000000);
    u_mem.cfg.backpressure(85);
    u_entropy.cfg.valid_pct = 90;
    u_key.cfg.ready_pct = 60;
    kat = $urandom_range(NumCtx - 1);
    others[0] = (kat + $urandom_range(5, 1)) % NumCtx;
    others[1] = (others[0] + $urandom_range(5, 1)) % NumCtx;
    $display("kat mix: known-answer context %0d, ordinary contexts %0d and %0d", kat, others[0],
             others[1]);

    u_mem.store.write_block(region(kat) + OffParam, kat_std_block);
    put_param(kat, 1, param_hqc1);
    ctx_open(kat, 16, 16);
    foreach (others[i]) begin
      put_param(others[i], 0, param_small);
      ctx_open(others[i], 16, 16);
    end
    reg_write(KaCtrlAddr, 32'(1) << kat);
    reg_expect(KaCtrlAddr, 32'(1) << kat, '1, "KA_CTRL with the known-answer context");

    // key generations, two ordinary jobs queued in each other context
    flags = desc_flags(0, 1'b0, 1'b0, 1'b0, 1'b1);
    kat_post(kat, kat_desc(kat, OpKeygen, 0, 0, flags, 32'hCA70_0000), kat_std_block, StOk,
             "supplied keygen, standard block", jobs[0], 64'h5EED_0000_0001, 64'h3A5C_0001, 1'b0);
    kat_post(kat, kat_desc(kat, OpKeygen, 1, 1, desc_flags(1, 1'b0, 1'b0, 1'b0, 1'b1),
                           32'hCA70_0001), param_block(param_hqc1), StOk,
             "supplied keygen, first-release block", jobs[1], 64'h5EED_0000_0002, 64'h3A5C_0002,
             1'b0);
    foreach (others[i]) begin
      ordinary.push_back(cjobs.size());
      post_slot_job(others[i], OpKeygen, 0, 0, 0, desc_flags(i, 1'b0, 1'b0, 1'b0),
                    32'hCA71_0000 | (others[i] << 8), StOk, 1'b0);
      ordinary.push_back(cjobs.size());
      post_slot_job(others[i], OpEncaps, 1, 0, 0, random_key_flags(i),
                    32'hCA71_0001 | (others[i] << 8), StOk, 1'b0);
    end
    doorbell(kat);
    foreach (others[i]) doorbell(others[i]);
    kat_finish(jobs[0]);
    kat_finish(jobs[1]);
    foreach (ordinary[i]) finish_job(ordinary[i], $sformatf("ordinary job %0d", i));
    ordinary.delete();

    // encapsulations with m and the salt supplied, a decapsulation in each other context
    flags = desc_flags(0, 1'b0, 1'b1, 1'b1, 1'b1);
    kat_post(kat, kat_desc(kat, OpEncaps, 0, 0, flags, 32'hCA70_0002, 0), kat_std_block, StOk,
             "supplied encaps, standard block", jobs[2], 64'h5EED_0000_0003, 64'h3A5C_0003, 1'b0);
    kat_post(kat, kat_desc(kat, OpEncaps, 1, 1, desc_flags(2, 1'b0, 1'b1, 1'b0, 1'b1),
                           32'hCA70_0003, 1), param_block(param_hqc1), StOk,
             "supplied encaps, first-release block", jobs[3], 64'h5EED_0000_0004, 64'h3A5C_0004,
             1'b0);
    foreach (others[i]) begin
      ordinary.push_back(cjobs.size());
      post_slot_job(others[i], OpDecaps, 2, 0, 1, random_key_flags(2 - i),
                    32'hCA71_0002 | (others[i] << 8), StOk, 1'b0);
    end
    doorbell(kat);
    foreach (others[i]) doorbell(others[i]);
    kat_finish(jobs[2]);
    kat_finish(jobs[3]);
    foreach (ordinary[i]) finish_job(ordinary[i], $sformatf("ordinary decapsulation %0d", i));

    // the standard's jobs again, the seed on new masks, every output the same
    kat_post(kat, kat_desc(kat, OpKeygen, 2, 0, desc_flags(2, 1'b0, 1'b0, 1'b0, 1'b1),
                           32'hCA70_0004), kat_std_block, StOk,
             "supplied keygen again, standard block", jobs[4], 64'h5EED_0000_0001,
             64'h3A5C_0005);
    kat_finish(jobs[4]);
    kat_keygen_result(jobs[0], first);
    kat_keygen_result(jobs[4], second);
    kat_expect_same(first, second, "standard keygen run twice: ek and dk");
    kat_post(kat, kat_desc(kat, OpEncaps, 2, 0, desc_flags(1, 1'b0, 1'b1, 1'b0, 1'b1),
                           32'hCA70_0005, 2), kat_std_block, StOk,
             "supplied encaps again, standard block", jobs[5], 64'h5EED_0000_0003,
             64'h3A5C_0006);
    kat_finish(jobs[5]);
    kat_encaps_result(jobs[2], first);
    kat_encaps_result(jobs[5], second);
    kat_expect_same(first, second, "standard encaps run twice: ciphertext and K");
    if (kat_first_entropy(jobs[0]) == kat_first_entropy(jobs[4])
        || kat_first_entropy(jobs[2]) == kat_first_entropy(jobs[5]))
      fail("the repeated jobs took the same entropy words");

    // the supplied ciphertext decapsulates to its K
    kat_post(kat, kat_desc(kat, OpDecaps, 3, 0, desc_flags(2, 1'b0, 1'b1, 1'b0), 32'hCA70_0006,
                           0), kat_std_block, StOk, "decaps of the supplied ciphertext", jobs[6]);
    kat_finish(jobs[6]);
    for (int unsigned j = 0; j < KeyBytes; j++) begin
      key_encaps[8*j+:8] = u_mem.store.read8(jobs[2].check.desc[6] + j)
          ^ u_mem.store.read8(jobs[2].check.desc[7] + j);
      key_decaps[8*j+:8] = u_mem.store.read8(jobs[6].check.desc[6] + j)
          ^ u_mem.store.read8(jobs[6].check.desc[7] + j);
    end
    if (key_decaps !== key_encaps) fail("decapsulation of the supplied ciphertext gave another K");

`ifdef DPK_MODEL
    if (sb_jobs_agreed < 13) fail($sformatf("%0d jobs agree with the model", sb_jobs_agreed));
`else
    fail("the known-answer mix compares every job with the reference model, missing in this build");
`endif
    admission_watch = 1'b0;
  endtask

  // LOCK written while a supplied job runs freezes ENABLE, the job keeps bit 52, and a context
  // left out of the mask cannot run supplied descriptors afterwards
  task automatic test_kat_lock();
    int unsigned ctx;
    int unsigned other;
    int unsigned mark;
    logic [31:0] mask;
    kat_job_t job;
    kat_job_t later;
    kat_begin(600000);
    ctx = $urandom_range(NumCtx - 1);
    other = (ctx + $urandom_range(NumCtx - 1, 1)) % NumCtx;
    u_mem.store.write_block(region(ctx) + OffParam, kat_std_block);
    put_param(ctx, 1, param_small);
    put_param(other, 1, param_small);
    ctx_open(ctx, 8, 8);
    ctx_open(other, 8, 8);
    mask = 32'(1) << ctx;
    reg_write(KaCtrlAddr, mask);

    kat_post(ctx, kat_desc(ctx, OpKeygen, 0, 0, desc_flags(0, 1'b0, 1'b0, 1'b0, 1'b1),
                           32'hCA10_0000), kat_std_block, StOk, "supplied keygen under the lock",
             job, 64'h10CC_0001, 64'h10CC_0101);
    while (!kat_running()) @(posedge clk);
    wait_cycles(500);
    reg_write(KaCtrlAddr, 32'h8000_0000, 4'b1000);
    reg_expect(KaCtrlAddr, mask | 32'h8000_0000, '1, "KA_CTRL after LOCK");
    reg_write(KaCtrlAddr, 32'(1) << other);
    reg_write(KaCtrlAddr, 32'h0000_FFFF, 4'b0011);
    reg_write(KaCtrlAddr, 32'h0000_0000, 4'b1000);
    reg_expect(KaCtrlAddr, mask | 32'h8000_0000, '1, "KA_CTRL after writes under the lock");
    reg_expect(ctx_reg(ctx, CtxStatus), 32'h1, 32'h1, "the supplied job ran through the writes");
    kat_finish(job);

    // the context left out ends at DESC before any read past its descriptor
    mark = bus_mark();
    kat_post(other, kat_desc(other, OpKeygen, 0, 1, desc_flags(0, 1'b0, 1'b0, 1'b0, 1'b1),
                             32'hCA10_0001), param_block(param_small), StDesc,
             "supplied keygen of a context outside the frozen mask", later, 64'h10CC_0002,
             64'h10CC_0102);
    kat_finish(later);
    kat_expect_desc_traffic(mark, other, "context outside the frozen mask");

    // the context in the mask still runs them
    kat_post(ctx, kat_desc(ctx, OpKeygen, 1, 1, desc_flags(0, 1'b0, 1'b0, 1'b0, 1'b1),
                           32'hCA10_0002), param_block(param_small), StOk,
             "supplied keygen of the context in the frozen mask", later, 64'h10CC_0003,
             64'h10CC_0103);
    kat_finish(later);
    reg_expect(KaCtrlAddr, mask | 32'h8000_0000, '1, "KA_CTRL at the end");
    admission_watch = 1'b0;
  endtask

  // the bursts since mark are the context's descriptor fetch and record write alone
  function automatic void kat_expect_desc_traffic(int unsigned mark, int unsigned ctx, string what);
    int unsigned reads;
    int unsigned writes;
    reads = 0;
    writes = 0;
    for (int unsigned i = mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (!b.write && b.id == 0 && b.beats == 16 && b.addr >= fw_desc_base[ctx]
          && b.addr < fw_desc_base[ctx] + 128 * fw_desc_size[ctx]
          && (b.addr - fw_desc_base[ctx]) % 128 == 0)
        reads++;
      else if (b.write && b.id == 0 && b.beats == 2 && b.addr >= fw_cpl_base[ctx]
               && b.addr < fw_cpl_base[ctx] + 16 * fw_cpl_size[ctx])
        writes++;
      else
        fail($sformatf("%s: %s of %0d beats at 0x%08h ID %0d besides the descriptor and record",
                       what, b.write ? "write" : "read", b.beats, b.addr, b.id));
    end
    if (reads != 1 || writes != 1)
      fail($sformatf("%s: %0d descriptor fetches and %0d record writes", what, reads, writes));
  endfunction

  // one supplied job that must end at an admission check
  task automatic kat_refused(input int unsigned ctx, input dpk_tb_desc_t d,
                             input dpk_tb_block_t param, input int unsigned status,
                             input string what);
    kat_job_t job;
    int unsigned mark;
    mark = bus_mark();
    kat_post(ctx, d, param, status, what, job, 64'hDE5C, 64'hDE5D);
    kat_finish(job, 20000);
    if (status == StDesc) kat_expect_desc_traffic(mark, ctx, what);
    else check_shell_traffic(mark, what);
    if (u_entropy.cfg.taken.size() != 0 && kat_admission(job) >= 0
        && admissions[kat_admission(job)].entropy_mark != u_entropy.cfg.taken.size())
      fail($sformatf("%s: entropy taken by a refused job", what));
  endtask

  // DESC for SUPPLIED without the context's bit and on a decapsulation, DESC on w8, and WINDOW on
  // the supplied buffers, whose extents are those of the Buffers table
  task automatic test_kat_desc();
    int unsigned ctx;
    longint unsigned win_end;
    dpk_tb_desc_t d;
    dpk_tb_block_t block;
    kat_job_t job;
    int unsigned supplied;
    int unsigned plain;
    kat_begin(600000);
    ctx = $urandom_range(NumCtx - 1);
    block = param_block(param_small);
    put_param(ctx, 0, param_small);
    ctx_open(ctx, 64, 64);
    win_end = region(ctx) + RegionBytes;
    supplied = desc_flags(0, 1'b0, 1'b1, 1'b0, 1'b1);
    plain = desc_flags(0, 1'b0, 1'b1, 1'b0);

    // the context's bit clear, the other fifteen set
    reg_write(KaCtrlAddr, 32'h0000_FFFF & ~(32'(1) << ctx));
    kat_refused(ctx, kat_desc(ctx, OpKeygen, 0, 0, desc_flags(0, 1'b0, 1'b0, 1'b0, 1'b1),
                              32'hCAD0_0000), block, StDesc, "supplied keygen, bit clear");
    kat_refused(ctx, kat_desc(ctx, OpEncaps, 0, 0, supplied, 32'hCAD0_0001), block, StDesc,
                "supplied encaps, bit clear");

    // every bit set: a supplied decapsulation is refused all the same
    reg_write(KaCtrlAddr, 32'h0000_FFFF);
    d = kat_desc(ctx, OpDecaps, 0, 0, plain, 32'hCAD0_0002);
    d.flags = supplied;
    kat_refused(ctx, d, block, StDesc, "supplied decaps, every bit set");
    d.flags = desc_flags(0, 1'b0, 1'b0, 1'b1, 1'b1);
    d.tag++;
    kat_refused(ctx, d, block, StDesc, "supplied decaps to the key port, every bit set");

    // w8 misaligned or with upper bits, on a supplied job and on one that does not use it
    for (int unsigned i = 0; i < 6; i++) begin
      d = kat_desc(ctx, i < 3 ? OpEncaps : OpKeygen, 0, 0, i < 3 ? supplied : 0,
                   32'hCAD1_0000 + i);
      case (i % 3)
        0: d.addr[7] = region(ctx) + KatOffPublic + 4;
        1: d.addr[7] = region(ctx) + KatOffPublic + 1;
        default: d.addr[7] = (region(ctx) + KatOffPublic) | (64'h1 << (32 + 5 * i));
      endcase
      kat_refused(ctx, d, block, StDesc,
                  $sformatf("w8 case %0d of opcode %0d", i % 3, d.opcode));
    end

    // WINDOW on each supplied buffer, one word past either end
    for (int unsigned i = 0; i < 4; i++) begin
      d = kat_desc(ctx, OpEncaps, 0, 0, supplied, 32'hCAD2_0000 + i);
      case (i)
        0: d.addr[2] = region(ctx) - 8;
        1: d.addr[3] = win_end - span_of(param_small.k) + 8;
        2: d.addr[7] = win_end - span_of(DefaultSaltBytes) + 8;
        default: d.addr[7] = region(ctx) - 16;
      endcase
      kat_refused(ctx, d, block, StWindow, $sformatf("supplied encaps window case %0d", i));
    end
    d = kat_desc(ctx, OpKeygen, 0, 0, desc_flags(0, 1'b0, 1'b0, 1'b0, 1'b1), 32'hCAD2_0010);
    d.addr[3] = win_end - span_of(DkBytes) + 8;
    kat_refused(ctx, d, block, StWindow, "supplied keygen, dk share 1 across the window end");

    // at the window end exactly the supplied buffers pass, and a plain job never checks w8
    kat_post(ctx, kat_desc(ctx, OpKeygen, 0, 0, 0, 32'hCAD3_0000), block, StOk, "key pair",
             job);
    kat_finish(job);
    d = kat_desc(ctx, OpEncaps, 1, 0, supplied, 32'hCAD3_0001);
    d.addr[3] = win_end - span_of(param_small.k);
    kat_post(ctx, d, block, StOk, "supplied share 1 at the window end", job, 64'hE4D, 64'hE4E);
    kat_finish(job);
    d = kat_desc(ctx, OpEncaps, 1, 0, supplied, 32'hCAD3_0003);
    d.addr[7] = win_end - span_of(DefaultSaltBytes);
    kat_post(ctx, d, block, StOk, "supplied salt at the window end", job, 64'hE5D, 64'hE5E);
    kat_finish(job);
    d = kat_desc(ctx, OpEncaps, 2, 0, plain, 32'hCAD3_0002);
    d.addr[7] = region(ctx) + 2 * RegionBytes;
    kat_post(ctx, d, block, StOk, "plain encaps with w8 outside the window", job);
    kat_finish(job);
    admission_watch = 1'b0;
  endtask

  // a supplied job to stop in its supplied reads: key generation under the first-release small
  // block (seed_KEM and sigma) or the standard's (seed_KEM alone), encapsulation under either
  function automatic dpk_tb_desc_t kat_stop_desc(int unsigned ctx, int unsigned kind,
                                                 int unsigned tag);
    int unsigned flags;
    flags = desc_flags(0, 1'b0, kind >= 2, 1'b0, 1'b1);
    return kat_desc(ctx, kind < 2 ? OpKeygen : OpEncaps, 2, kind % 2, flags, tag, kind % 2);
  endfunction

  function automatic string kat_stop_name(int unsigned kind);
    string names[4] = '{"keygen, first-release block", "keygen, standard block",
                        "encaps, first-release block", "encaps, standard block"};
    return names[kind];
  endfunction

  // ABORT or an alarm at several offsets into the supplied reads of each kind of job. A reference
  // run of each kind measures how long the reads last. Every stopped job gets its record with bit
  // 52, has written nothing, and leaves the RAMs and the DMA's read buffers zero.
  task automatic kat_stop_test(input bit alarm_cause);
    int unsigned ctx;
    int unsigned tag;
    dpk_tb_block_t blocks[2];
    kat_job_t job;
    kat_begin(2000000);
    ctx = $urandom_range(NumCtx - 1);
    tag = alarm_cause ? 32'hCAA0_0000 : 32'hCAB0_0000;
    blocks[0] = param_block(param_small);
    blocks[1] = kat_std_block;
    u_mem.store.write_block(region(ctx) + OffParam, blocks[0]);
    u_mem.store.write_block(region(ctx) + OffParam + 128, blocks[1]);
    ctx_open(ctx, 16, 16);
    reg_write(KaCtrlAddr, 32'(1) << ctx);

    // the keys that the encapsulations read
    for (int unsigned set = 0; set < 2; set++) begin
      kat_post(ctx, kat_desc(ctx, OpKeygen, set, set, 0, tag), blocks[set], StOk,
               $sformatf("key pair %0d", set), job);
      kat_finish(job);
      tag++;
    end

    // slow reads, without random stalls, so that the offsets land where they are aimed
    u_mem.cfg.zero_wait();
    u_mem.cfg.latency = 24;
    u_entropy.cfg.valid_pct = 100;

    for (int unsigned kind = 0; kind < 4; kind++) begin
      longint unsigned length;
      int unsigned offsets[$];
      string name;
      name = kat_stop_name(kind);
      kat_forget_reads();
      kat_post(ctx, kat_stop_desc(ctx, kind, tag), blocks[kind%2], StOk, {"reference ", name},
               job, 64'h570F + kind, 64'h570E + kind);
      tag++;
      kat_finish(job);
      if (kat_reads_first() == 0 || kat_reads_last() <= kat_reads_first()) begin
        fail($sformatf("%s: supplied reads not seen in the reference run", name));
        continue;
      end
      length = kat_reads_last() - kat_reads_first();
      $display("kat stop: %s reads its inputs in %0d cycles", name, length);
      offsets = '{0, 1, 2, length / 4, length / 2, (3 * length) / 4, length > 12 ? length - 12 : 0};
      foreach (offsets[i]) begin
        kat_stop_run(ctx, kind, blocks[kind%2], tag, alarm_cause, offsets[i]);
        tag++;
      end
    end

    // the context recovers
    u_mem.cfg.backpressure(80);
    kat_post(ctx, kat_stop_desc(ctx, 2, tag), blocks[0], StOk, "supplied encaps after the stops",
             job, 64'h570F, 64'h57AA);
    kat_finish(job);
    admission_watch = 1'b0;
  endtask

  task automatic kat_stop_run(input int unsigned ctx, input int unsigned kind,
                              input dpk_tb_block_t param, input int unsigned tag,
                              input bit alarm_cause, input int unsigned offset);
    kat_job_t job;
    string what;
    int unsigned mark;
    int unsigned keys;
    longint unsigned fire;
    logic [31:0] data;
    what = $sformatf("%s at offset %0d of the supplied reads of %s",
                     alarm_cause ? "alarm" : "abort", offset, kat_stop_name(kind));
    mark = bus_mark();
    keys = u_key.cfg.beats.size();
    kat_forget_reads();
    kat_post(ctx, kat_stop_desc(ctx, kind, tag), param, alarm_cause ? StAlarm : StAbort, what, job,
             64'h570F + kind, 64'h5700 + tag);
    while (kat_reads_first() == 0) begin
      @(posedge clk);
      if (cycle - job.posted > 100000) begin
        fail($sformatf("%s: the supplied reads never started", what));
        return;
      end
    end
    fire = kat_reads_first() + offset;
    while (cycle < fire) @(posedge clk);

    // the cause must reach the port while supplied beats are still to come
    if (alarm_cause) begin
      @(negedge clk);
      alarm = 1'b1;
      wait_cycles(30);
      alarm = 1'b0;
    end else begin
      reg_write(ctx_reg(ctx, CtxCtrl), 32'h3);
    end
    if (kat_cause_cycle(alarm_cause) < kat_reads_first())
      fail($sformatf("%s: the %s came after the supplied reads", what,
                     alarm_cause ? "alarm" : "abort"));
    kat_finish(job, 100000);
    $display("kat stop: %s, reads from cycle %0d to %0d, cause in cycle %0d, %s", what,
             kat_reads_first(), kat_reads_last(), kat_cause_cycle(alarm_cause),
             status_name(job.cpl.status));

    // no output written and no key sent, the supplied inputs being read before any output
    for (int unsigned i = mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (b.write && (b.addr < fw_cpl_base[ctx]
                      || b.addr >= fw_cpl_base[ctx] + 16 * fw_cpl_size[ctx]))
        fail($sformatf("%s: write of %0d beats at 0x%08h", what, b.beats, b.addr));
    end
    if (u_key.cfg.beats.size() != keys) fail($sformatf("%s: key port beats", what));

    // the context as after a stop in the dk read
    if (alarm_cause) begin
      reg_expect(RegStatus, 32'h1, 32'h3, {what, ": STATUS"});
      reg_write(RegAlarmClear, 32'h1);
      reg_poll(RegStatus, 32'hB, 32'h0, 100000, {what, ": alarm cleared and zeroization done"});
      reg_expect(ctx_reg(ctx, CtxCtrl), 32'h1, 32'h3, {what, ": CTRL"});
    end else begin
      reg_expect(ctx_reg(ctx, CtxCtrl), 32'h0, 32'h3, {what, ": CTRL"});
      reg_write(ctx_reg(ctx, CtxCtrl), 32'h1);
    end
    reg_read(ctx_reg(ctx, CtxStatus), data);
    if (data[15:8] != 8'(job.check.status) || data[0])
      fail($sformatf("%s: context STATUS 0x%08h", what, data));
  endtask

  task automatic test_kat_abort();
    kat_stop_test(1'b0);
  endtask

  task automatic test_kat_alarm();
    kat_stop_test(1'b1);
  endtask
