  // output buffers of a job, by role
  localparam int unsigned SbEk = 0;
  localparam int unsigned SbDk = 1;
  localparam int unsigned SbCt = 2;
  localparam int unsigned SbKey = 3;
  localparam int unsigned SbBuffers = 4;
  localparam int unsigned SbWriteCapacity = 8192;
  localparam int unsigned SbReportLimit = 4;
  localparam int unsigned SbEntropyCutoff = 16;

  // one completion record and, for a job run to its end, what the model needs to run it again
  typedef struct {
    string what;
    int unsigned ctx;
    int unsigned desc_index;
    int unsigned tag;
    int unsigned opcode;
    int unsigned status;
    dpk_tb_block_t desc;
    dpk_tb_block_t param;
    // record bit 52, and the context's KA_CTRL.ENABLE bit as the DESC check sees it
    bit supplied;
    bit ka_enable;
    bit use_model;
    // set by the old entry points, whose callers checked and counted the record themselves
    bit record_checked;
    longint unsigned win_base;
    longint unsigned win_end;
    int unsigned entropy_cutoff;
    longint unsigned image_addr[$];
    logic [63:0] image_data[$];
    logic [63:0] entropy[$];
    // key-port beats of the job, up to the end of the log when key_last is negative
    int unsigned key_first;
    int key_last;
    // fill index of each share of a prefilled buffer, negative where the gaps are not checked
    int fill0[SbBuffers];
    int fill1[SbBuffers];
    // first write beat of the job, negative where the order of the K writes is not checked
    int wbeat_mark;
    // bounds on the record's cycle count, 0 where the test sets none
    longint unsigned doorbell_to_record;
    longint unsigned sweep_cycles;
    string dump_label;
    logic [255:0] key;
  } sb_job_t;

  // jobs whose outputs agreed with the model, and the bytes compared in them
  int unsigned sb_jobs_agreed = 0;
  longint unsigned sb_bytes_agreed = 0;

  int sb_dump_fd = 0;

  // output buffers are prefilled with distinct words, so that a missing write shows
  int unsigned kg_fill = 0;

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

  // a record checked on its own fields
  function automatic sb_job_t sb_record_job(input int unsigned ctx, input int unsigned tag,
                                            input int unsigned status, input int unsigned opcode,
                                            input int unsigned desc_index, input string what);
    sb_job_t job;
    job.what = what;
    job.ctx = ctx;
    job.desc_index = desc_index;
    job.tag = tag;
    job.opcode = opcode;
    job.status = status;
    job.desc = '0;
    job.param = '0;
    job.supplied = 1'b0;
    job.ka_enable = ka_enabled(ctx);
    job.use_model = 1'b0;
    job.record_checked = 1'b0;
    job.win_base = region(ctx);
    job.win_end = region(ctx) + RegionBytes;
    job.entropy_cutoff = SbEntropyCutoff;
    job.key_first = 0;
    job.key_last = -1;
    foreach (job.fill0[b]) begin
      job.fill0[b] = -1;
      job.fill1[b] = -1;
    end
    job.wbeat_mark = -1;
    job.doorbell_to_record = 0;
    job.sweep_cycles = 0;
    job.dump_label = "";
    job.key = '0;
    return job;
  endfunction

  // a job that the model runs again from its descriptor and parameter block
  function automatic sb_job_t sb_model_job(input int unsigned ctx, input dpk_tb_block_t desc,
                                           input dpk_tb_block_t param,
                                           input int unsigned desc_index,
                                           input int unsigned status, input string what);
    sb_job_t job;
    job = sb_record_job(ctx, desc[0][63:32], status, desc[0][7:0], desc_index, what);
    job.desc = desc;
    job.param = param;
    job.supplied = desc[0][8+DescSuppliedBit] && status != StDesc;
    job.use_model = 1'b1;
    return job;
  endfunction

  // memory words the job reads, as they are now
  function automatic void sb_image(inout sb_job_t job, input longint unsigned addr,
                                   input int unsigned words);
    for (int unsigned i = 0; i < words; i++) begin
      job.image_addr.push_back(addr + 8 * i);
      job.image_data.push_back(u_mem.store.read64(addr + 8 * i));
    end
  endfunction

  // entropy words of the job from the entropy source's log
  function automatic void sb_entropy_taken(inout sb_job_t job, input int unsigned first,
                                           input int unsigned last);
    for (int unsigned i = first; i < last; i++) job.entropy.push_back(u_entropy.cfg.taken[i]);
  endfunction

  function automatic logic [63:0] sb_image_word(input sb_job_t job, input longint unsigned addr);
    foreach (job.image_addr[i]) if (job.image_addr[i] == addr) return job.image_data[i];
    return 'x;
  endfunction

  // the record's own fields, counted once for the PASS line
  task automatic sb_record(input sb_job_t job, input dpk_tb_cpl_t cpl);
    if (job.record_checked) return;
    if (cpl.status != job.status)
      fail($sformatf("%s: status %s, expected %s", job.what, status_name(cpl.status),
                     status_name(job.status)));
    if (cpl.tag != job.tag)
      fail($sformatf("%s: tag 0x%08h, expected 0x%08h", job.what, cpl.tag, job.tag));
    if (cpl.opcode != job.opcode)
      fail($sformatf("%s: opcode %0d, expected %0d", job.what, cpl.opcode, job.opcode));
    if (cpl.ctx != job.ctx)
      fail($sformatf("%s: context %0d, expected %0d", job.what, cpl.ctx, job.ctx));
    if (cpl.desc_index != job.desc_index)
      fail($sformatf("%s: descriptor index %0d, expected %0d", job.what, cpl.desc_index,
                     job.desc_index));
    if (cpl.supplied != job.supplied)
      fail($sformatf("%s: record bit 52 is %0d, expected %0d", job.what, cpl.supplied,
                     job.supplied));
    if (cpl.w0[63:53] != '0 || cpl.w1[63:48] != '0)
      fail($sformatf("%s: reserved completion bits set (0x%016h 0x%016h)", job.what, cpl.w0,
                     cpl.w1));
    if (cpl.cycles == 0 || cpl.cycles > cycle_budget)
      fail($sformatf("%s: cycle count %0d", job.what, cpl.cycles));
    jobs_checked++;
  endtask

  // the record, then for a job that ended OK every output against the model and the dump
  task automatic sb_check(inout sb_job_t job, input dpk_tb_cpl_t cpl);
    sb_record(job, cpl);

    // the count runs from admission, after the doorbell, to the stop, before the record
    if (job.doorbell_to_record != 0 && cpl.cycles >= job.doorbell_to_record)
      fail($sformatf("%s: record counts %0d cycles, %0d passed from the doorbell to the record",
                     job.what, cpl.cycles, job.doorbell_to_record));
    if (job.sweep_cycles != 0 && cpl.cycles < job.sweep_cycles)
      fail($sformatf("%s: record counts %0d cycles, the sweep alone took %0d", job.what,
                     cpl.cycles, job.sweep_cycles));

    if (!job.use_model || job.status != StOk || cpl.status != StOk) return;
`ifdef DPK_MODEL
    sb_compare(job, cpl);
`else
    fail($sformatf("%s: built without the reference model, outputs cannot be checked", job.what));
`endif
    sb_dump(job);
  endtask

  // a record of a job that the test does not run in the model, often one that stops early
  task automatic expect_cpl(input dpk_tb_cpl_t cpl, input int unsigned ctx, input int unsigned tag,
                            input int unsigned status, input int unsigned opcode,
                            input int unsigned desc_index, input string what,
                            input bit supplied = 1'b0);
    sb_job_t job;
    job = sb_record_job(ctx, tag, status, opcode, desc_index, what);
    job.supplied = supplied;
    sb_record(job, cpl);
  endtask

  // byte of a field recombined from two share buffers, in memory or in the job's image
  function automatic logic [7:0] sb_share_byte(input sb_job_t job, input bit image,
                                               input longint unsigned addr0,
                                               input longint unsigned addr1);
    logic [63:0] word0;
    logic [63:0] word1;
    if (!image) return u_mem.store.read8(addr0) ^ u_mem.store.read8(addr1);
    word0 = sb_image_word(job, addr0 & ~64'h7);
    word1 = sb_image_word(job, addr1 & ~64'h7);
    return word0[8*(addr0%8)+:8] ^ word1[8*(addr1%8)+:8];
  endfunction

  // seed_KEM and sigma of a key generation against the values it took
  function automatic void sb_seed_sources(input sb_job_t job, input longint unsigned dk0,
                                          input longint unsigned dk1);
    int unsigned seed_bytes;
    int unsigned sigma_bytes;
    int unsigned seed_words;
    int unsigned sigma_words;
    int unsigned needed;
    bit ks_std;
    seed_bytes = job.param[13][53:48];
    sigma_bytes = sigma_length(job.param);
    seed_words = (seed_bytes + 7) / 8;
    sigma_words = (sigma_bytes + 7) / 8;
    ks_std = job.param[2][48];
    needed = PrngSeedWords + 2 * seed_words + 1 + (ks_std ? 0 : 2 * sigma_words + 1);
    if (!job.supplied && job.entropy.size() < needed) begin
      fail($sformatf("%s: %0d entropy words, the draws need %0d", job.what, job.entropy.size(),
                     needed));
      return;
    end
    for (int unsigned j = 0; j < seed_bytes; j++) begin
      logic [63:0] drawn;
      logic [7:0] source;
      longint unsigned at;
      at = job.param[14][47:32] + j;
      drawn = job.supplied ? '0
          : job.entropy[PrngSeedWords+j/8] ^ job.entropy[PrngSeedWords+1+seed_words+j/8];
      source = job.supplied ? sb_share_byte(job, 1'b1, job.desc[3] + at, job.desc[4] + at)
                            : drawn[8*(j%8)+:8];
      if (sb_share_byte(job, 1'b0, dk0 + at, dk1 + at) !== source)
        fail($sformatf("%s: seed_KEM byte %0d does not recombine to the %s", job.what, j,
                       job.supplied ? "supplied shares" : "entropy draw"));
    end
    if (ks_std) return;
    for (int unsigned j = 0; j < sigma_bytes; j++) begin
      logic [63:0] drawn;
      logic [7:0] source;
      longint unsigned at;
      int unsigned first;
      at = job.param[14][31:16] + j;
      first = PrngSeedWords + 2 * seed_words + 1;
      drawn = job.supplied ? '0 : job.entropy[first+j/8] ^ job.entropy[first+1+sigma_words+j/8];
      source = job.supplied ? sb_share_byte(job, 1'b1, job.desc[3] + at, job.desc[4] + at)
                            : drawn[8*(j%8)+:8];
      if (sb_share_byte(job, 1'b0, dk0 + at, dk1 + at) !== source)
        fail($sformatf("%s: sigma byte %0d does not recombine to the %s", job.what, j,
                       job.supplied ? "supplied shares" : "entropy draw"));
    end
  endfunction

`ifdef DPK_MODEL
  // the model's writes, record and key beats against what the block did
  task automatic sb_compare(inout sb_job_t job, input dpk_tb_cpl_t cpl);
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
    longint unsigned base0[SbBuffers];
    longint unsigned base1[SbBuffers];
    int unsigned span[SbBuffers];
    int unsigned first[SbBuffers];
    int unsigned written[SbBuffers];
    string names[SbBuffers];
    logic [7:0] model_byte[];
    bit model_set[];
    logic [255:0] memory_key;
    int unsigned total;
    int unsigned outside;
    int unsigned bytes_compared;
    int unsigned errors_before;
    int unsigned key_last;
    bit key_mem;
    bit key_port;
    int result;
    errors_before = tb_errors;
    key_mem = job.desc[0][8+FlagKeyMem];
    key_port = job.desc[0][8+FlagKeyPort];
    names = '{"ek", "dk", "ciphertext", "K"};

    // buffers the job writes, share 1 beside share 0 for dk and K
    foreach (span[b]) begin
      base0[b] = 0;
      base1[b] = 0;
      span[b] = 0;
      written[b] = 0;
    end
    if (job.opcode == OpKeygen) begin
      base0[SbEk] = job.desc[2];
      span[SbEk] = span_of(job.param[13][47:32]);
      base0[SbDk] = job.desc[3];
      base1[SbDk] = job.desc[4];
      span[SbDk] = span_of(job.param[14][63:48]);
    end else begin
      if (job.opcode == OpEncaps) begin
        base0[SbCt] = job.desc[5];
        span[SbCt] = span_of(job.param[15][63:48]);
      end
      if (key_mem) begin
        base0[SbKey] = job.desc[6];
        base1[SbKey] = job.desc[7];
        span[SbKey] = KeyBytes;
      end
    end
    total = 0;
    foreach (span[b]) begin
      first[b] = total;
      total += span[b];
    end
    model_byte = new[total];
    model_set = new[total];

    // one run of the model
    foreach (desc_words[i]) desc_words[i] = job.desc[i];
    foreach (param_words[i]) param_words[i] = job.param[i];
    image_addr = new[job.image_addr.size()];
    image_data = new[job.image_data.size()];
    foreach (image_addr[i]) begin
      image_addr[i] = job.image_addr[i];
      image_data[i] = job.image_data[i];
    end
    entropy = new[job.entropy.size()];
    foreach (entropy[i]) entropy[i] = job.entropy[i];
    write_addr = new[SbWriteCapacity];
    write_data = new[SbWriteCapacity];
    write_strb = new[SbWriteCapacity];
    dpk_model_setup(job.desc_index, 32'(job.win_base), 32'(job.win_end), job.entropy_cutoff);
    dpk_model_setup_ka(32'(job.ka_enable));
    result = dpk_model_run_job(job.ctx, desc_words, param_words, image_addr, image_data, entropy,
                               write_addr, write_data, write_strb, write_count, cpl_words,
                               key_words, key_count);
    if (result != 0) begin
      fail($sformatf("%s: reference model returned %0d on %0d entropy words", job.what, result,
                     entropy.size()));
      return;
    end

    // record
    if (cpl_words[0] != cpl.w0)
      fail($sformatf("%s: record word 0 is 0x%016h, model 0x%016h", job.what, cpl.w0,
                     cpl_words[0]));
    if (cpl_words[1][63:32] != cpl.w1[63:32])
      fail($sformatf("%s: record word 1 is 0x%016h, model 0x%016h", job.what, cpl.w1,
                     cpl_words[1]));
    if (write_count == 0 && key_count == 0)
      fail($sformatf("%s: the model predicts neither writes nor key beats", job.what));
    else if (write_count == 0 && (job.opcode != OpDecaps || key_mem))
      fail($sformatf("%s: the model predicts no memory writes", job.what));

    // model bytes by buffer, a share-0 word carrying share 0 xor share 1
    outside = 0;
    for (int unsigned i = 0; i < write_count; i++) begin
      for (int b = 0; b < 8; b++) begin
        longint unsigned at;
        bit placed;
        if (!write_strb[i][b]) continue;
        at = write_addr[i] + b;
        placed = 1'b0;
        foreach (span[k]) begin
          if (span[k] != 0 && at >= base0[k] && at < base0[k] + span[k]) begin
            model_byte[first[k]+at-base0[k]] = write_data[i][8*b+:8];
            model_set[first[k]+at-base0[k]] = 1'b1;
            written[k]++;
            placed = 1'b1;
          end
        end
        if (!placed) begin
          outside++;
          if (outside <= SbReportLimit)
            fail($sformatf("%s: model wrote 0x%08h outside the job's buffers", job.what, at));
        end
      end
    end
    if (outside > SbReportLimit)
      fail($sformatf("%s: model wrote %0d bytes outside the job's buffers", job.what, outside));
    if (job.opcode == OpKeygen
        && (written[SbEk] != job.param[13][53:48] + (job.param[0][15:0] + 7) / 8
            || written[SbDk] != 2 * job.param[13][53:48] + sigma_length(job.param)))
      fail($sformatf("%s: model gave %0d ek and %0d dk bytes for the fields", job.what,
                     written[SbEk], written[SbDk]));

    // every byte of each buffer, the model's value where it writes and the prefill elsewhere
    bytes_compared = 0;
    foreach (span[k]) begin
      int unsigned errors;
      errors = 0;
      for (int unsigned a = 0; a < span[k]; a++) begin
        logic [7:0] share0;
        logic [7:0] share1;
        logic [63:0] fill0;
        logic [63:0] fill1;
        bit wrong;
        share0 = u_mem.store.read8(base0[k] + a);
        share1 = base1[k] != 0 ? u_mem.store.read8(base1[k] + a) : 8'h00;
        fill0 = job.fill0[k] >= 0 ? kg_fill_word(job.fill0[k] + a / 8) : '0;
        fill1 = job.fill1[k] >= 0 ? kg_fill_word(job.fill1[k] + a / 8) : '0;
        if (model_set[first[k]+a]) begin
          bytes_compared++;
          wrong = (share0 ^ share1) !== model_byte[first[k]+a];
        end else begin
          wrong = (job.fill0[k] >= 0 && share0 !== fill0[8*(a%8)+:8])
              || (base1[k] != 0 && job.fill1[k] >= 0 && share1 !== fill1[8*(a%8)+:8]);
          if (k == SbKey) wrong = 1'b1;
        end
        if (wrong) begin
          errors++;
          if (errors > SbReportLimit) continue;
          if (k == SbKey && !model_set[first[k]+a])
            fail($sformatf("%s: model left K byte %0d unwritten", job.what, a));
          else if (!model_set[first[k]+a])
            fail($sformatf("%s: %s byte %0d is 0x%02h 0x%02h, expected untouched fill", job.what,
                           names[k], a, share0, share1));
          else if (base1[k] != 0)
            fail($sformatf("%s: %s byte %0d shares 0x%02h 0x%02h, model 0x%02h recombined",
                           job.what, names[k], a, share0, share1, model_byte[first[k]+a]));
          else
            fail($sformatf("%s: %s byte %0d is 0x%02h, model 0x%02h", job.what, names[k], a,
                           share0, model_byte[first[k]+a]));
        end
      end
      if (errors > SbReportLimit)
        fail($sformatf("%s: %0d %s bytes differ in all", job.what, errors, names[k]));
    end

    // no word of a two-share buffer written unmasked
    foreach (span[k]) begin
      if (base1[k] == 0) continue;
      for (int unsigned w = 0; w < span[k] / 8; w++) begin
        logic [63:0] share0;
        logic [63:0] share1;
        bit full;
        full = 1'b1;
        for (int b = 0; b < 8; b++) full &= model_set[first[k]+8*w+b];
        if (!full) continue;
        share0 = u_mem.store.read64(base0[k] + 8 * w);
        share1 = u_mem.store.read64(base1[k] + 8 * w);
        if (share0 == share1 || share0 == (share0 ^ share1) || share1 == (share0 ^ share1))
          fail($sformatf("%s: %s word %0d written unmasked (0x%016h, 0x%016h)", job.what,
                         names[k], w, share0, share1));
      end
    end

    // seed_KEM, and sigma where it is not derived, recombine to their source: the supplied
    // shares in known-answer mode, the entropy draws after the reseed otherwise
    if (job.opcode == OpKeygen) sb_seed_sources(job, base0[SbDk], base1[SbDk]);

    // a supplied job draws nothing, its entropy words are reseeds alone
    if (job.supplied && job.entropy.size() % PrngSeedWords != 0)
      fail($sformatf("%s: %0d entropy words in a supplied job, not whole reseeds", job.what,
                     job.entropy.size()));

    // the supplied salt is the ciphertext's
    if (job.supplied && job.opcode == OpEncaps)
      for (int unsigned j = 0; j < job.param[13][60:56]; j++) begin
        logic [63:0] word;
        word = sb_image_word(job, job.desc[8] + 8 * (j / 8));
        if (u_mem.store.read8(base0[SbCt] + job.param[15][47:32] + j) !== word[8*(j%8)+:8])
          fail($sformatf("%s: salt byte %0d is not the supplied byte", job.what, j));
      end

    // K from memory
    memory_key = '0;
    if (key_mem)
      for (int unsigned a = 0; a < KeyBytes; a++)
        memory_key[8*a+:8] = u_mem.store.read8(base0[SbKey] + a)
            ^ u_mem.store.read8(base1[SbKey] + a);
    job.key = memory_key;

    // K share 0 written before share 1, and both before the key port's first beat. The memory
    // model and the key sink count the same cycles, both from the end of reset.
    if (job.wbeat_mark >= 0 && u_key.cycle != u_mem.cycle)
      fail("key sink and memory model count different cycles");
    if (key_mem && job.wbeat_mark >= 0) begin
      longint unsigned share0_last;
      longint unsigned share1_first;
      longint unsigned share1_last;
      share0_last = 0;
      share1_first = 0;
      share1_last = 0;
      for (int unsigned i = job.wbeat_mark; i < u_mem.store.wbeats.size(); i++) begin
        dpk_tb_wbeat_t w;
        w = u_mem.store.wbeats[i];
        if (w.addr >= base0[SbKey] && w.addr < base0[SbKey] + KeyBytes) share0_last = w.cycle;
        if (w.addr >= base1[SbKey] && w.addr < base1[SbKey] + KeyBytes) begin
          if (share1_first == 0) share1_first = w.cycle;
          share1_last = w.cycle;
        end
      end
      if (share0_last == 0 || share1_first == 0)
        fail($sformatf("%s: K share buffers not both written", job.what));
      if (share1_first != 0 && share1_first < share0_last)
        fail($sformatf("%s: K share 1 written from cycle %0d, share 0 until cycle %0d", job.what,
                       share1_first, share0_last));
      if (key_port && u_key.cfg.beats.size() > job.key_first
          && (u_key.cfg.beats[job.key_first].cycle <= share1_last
              || u_key.cfg.beats[job.key_first].cycle <= share0_last))
        fail($sformatf("%s: key port beat in cycle %0d, K buffer writes until cycle %0d",
                       job.what, u_key.cfg.beats[job.key_first].cycle, share1_last));
    end

    // key port, share 0 then share 1 tagged with the job's context
    key_last = job.key_last < 0 ? u_key.cfg.beats.size() : job.key_last;
    if (key_last < job.key_first) key_last = job.key_first;
    if (key_last - job.key_first != key_count)
      fail($sformatf("%s: %0d key beats, model %0d", job.what, key_last - job.key_first,
                     key_count));
    if (key_port && key_count != 2)
      fail($sformatf("%s: model gave %0d key beats", job.what, key_count));
    if (!key_port && key_last != job.key_first)
      fail($sformatf("%s: key port beats without KEY_PORT", job.what));
    for (int unsigned i = job.key_first; i < key_last; i++) begin
      if (u_key.cfg.beats[i].share != (i - job.key_first) % 2
          || u_key.cfg.beats[i].ctx != job.ctx)
        fail($sformatf("%s: key beat %0d has share %0d context %0d", job.what, i - job.key_first,
                       u_key.cfg.beats[i].share, u_key.cfg.beats[i].ctx));
    end
    if (key_count == 2 && key_last - job.key_first == 2) begin
      logic [255:0] model_key;
      logic [255:0] port_key;
      for (int w = 0; w < 4; w++) model_key[64*w+:64] = key_words[w] ^ key_words[4+w];
      port_key = u_key.cfg.beats[job.key_first].data ^ u_key.cfg.beats[job.key_first+1].data;
      if (port_key !== model_key)
        fail($sformatf("%s: key port recombines to 0x%064h, model 0x%064h", job.what, port_key,
                       model_key));
      if (u_key.cfg.beats[job.key_first].data == u_key.cfg.beats[job.key_first+1].data)
        fail($sformatf("%s: key port shares are equal", job.what));
      if (key_mem && port_key !== memory_key)
        fail($sformatf("%s: key port and K buffers recombine to different keys", job.what));
      if (!key_mem) job.key = port_key;
    end

    if (tb_errors == errors_before) begin
      sb_jobs_agreed++;
      sb_bytes_agreed += bytes_compared;
    end
    $display("%s: %0d bytes and %0d key beats agree with the model", job.what, bytes_compared,
             key_count);
  endtask
`endif

  // inputs as read and outputs as written, for the recomputation outside the simulator
  task automatic sb_dump(input sb_job_t job);
    string file;
    longint unsigned ek_span;
    longint unsigned dk_span;
    longint unsigned ct_span;
    if (job.dump_label == "") return;
    if (sb_dump_fd == 0) begin
      if (!$value$plusargs("dump=%s", file)) return;
      sb_dump_fd = $fopen(file, "w");
      if (sb_dump_fd == 0) $fatal(1, "cannot write %s", file);
    end
    ek_span = span_of(job.param[13][47:32]);
    dk_span = span_of(job.param[14][63:48]);
    ct_span = span_of(job.param[15][63:48]);
    $fwrite(sb_dump_fd, "job %s\n", job.dump_label);
    for (int i = 0; i < 16; i++) $fwrite(sb_dump_fd, "param %016h\n", job.param[i]);
    foreach (job.entropy[i]) $fwrite(sb_dump_fd, "entropy %016h\n", job.entropy[i]);
    if (job.opcode == OpKeygen) begin
      for (int unsigned w = 0; w < ek_span / 8; w++)
        $fwrite(sb_dump_fd, "ek %016h\n", u_mem.store.read64(job.desc[2] + 8 * w));
      for (int unsigned w = 0; w < dk_span / 8; w++)
        $fwrite(sb_dump_fd, "dk %016h %016h\n", u_mem.store.read64(job.desc[3] + 8 * w),
                u_mem.store.read64(job.desc[4] + 8 * w));
    end else begin
      foreach (job.image_addr[i])
        if (job.image_addr[i] >= job.desc[2] && job.image_addr[i] < job.desc[2] + ek_span)
          $fwrite(sb_dump_fd, "ek %016h\n", job.image_data[i]);
      if (job.opcode == OpDecaps) begin
        for (int unsigned w = 0; w < dk_span / 8; w++)
          $fwrite(sb_dump_fd, "dk %016h\n", sb_image_word(job, job.desc[3] + 8 * w)
                  ^ sb_image_word(job, job.desc[4] + 8 * w));
        for (int unsigned w = 0; w < ct_span / 8; w++)
          $fwrite(sb_dump_fd, "ct %016h\n", sb_image_word(job, job.desc[5] + 8 * w));
      end else begin
        for (int unsigned w = 0; w < ct_span / 8; w++)
          $fwrite(sb_dump_fd, "ct %016h\n", u_mem.store.read64(job.desc[5] + 8 * w));
      end
      for (int w = 0; w < 4; w++) $fwrite(sb_dump_fd, "key %016h\n", job.key[64*w+:64]);
    end
    $fflush(sb_dump_fd);
  endtask

  // the old entry point of the multiplier and encapsulation tests, whose callers check the record
  task automatic check_against_model(input int unsigned ctx, input dpk_tb_block_t desc,
                                     input dpk_tb_block_t param, input int unsigned entropy_mark,
                                     input dpk_tb_cpl_t cpl, input longint unsigned image_base = 0,
                                     input int unsigned image_words = 0,
                                     input int desc_index = -1);
    sb_job_t job;
    job = sb_model_job(ctx, desc, param, desc_index < 0 ? 0 : desc_index, StOk, "model check");
    job.record_checked = 1'b1;
    sb_image(job, image_base, image_words);
    sb_entropy_taken(job, entropy_mark, u_entropy.cfg.taken.size());
    sb_check(job, cpl);
  endtask
