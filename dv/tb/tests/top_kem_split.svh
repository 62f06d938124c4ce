  // One job per run, on inputs that the reference model makes and places in memory, so that an
  // encapsulation or a decapsulation needs no earlier job on the block.

  localparam int unsigned KemFixtureWords = 256;
  localparam int unsigned KemFixtureWrites = 8192;

  // entropy words of the last fixture, for the job dump
  logic [63:0] kem_fixture_entropy[$];

`ifdef DPK_MODEL
  // a job on the model alone, every write it makes placed in memory with its own share split; the
  // key it gives on the port is returned
  function automatic bit kem_fixture_run(input int unsigned ctx, input dpk_tb_block_t desc,
                                         input dpk_tb_block_t param,
                                         input longint unsigned image[$],
                                         input bit writes, output logic [255:0] key);
    longint unsigned desc_words[16];
    longint unsigned param_words[16];
    longint unsigned image_addr[];
    longint unsigned image_data[];
    longint unsigned entropy[];
    longint unsigned write_addr[];
    longint unsigned write_data[];
    int unsigned write_strb[];
    int unsigned write_kind[];
    longint unsigned cpl_words[2];
    longint unsigned key_words[8];
    int unsigned write_count;
    int unsigned key_count;
    dpk_tb_cpl_t cpl;
    int result;
    key = '0;
    foreach (desc_words[i]) desc_words[i] = desc[i];
    foreach (param_words[i]) param_words[i] = param[i];
    image_addr = new[image.size()];
    image_data = new[image.size()];
    foreach (image_addr[i]) begin
      image_addr[i] = image[i];
      image_data[i] = u_mem.store.read64(image[i]);
    end
    entropy = new[KemFixtureWords];
    kem_fixture_entropy.delete();
    foreach (entropy[i]) begin
      entropy[i] = kem_random_word();
      kem_fixture_entropy.push_back(entropy[i]);
    end
    write_addr = new[KemFixtureWrites];
    write_data = new[KemFixtureWrites];
    write_strb = new[KemFixtureWrites];
    write_kind = new[KemFixtureWrites];
    dpk_model_setup(0, 32'(region(ctx)), 32'(region(ctx) + RegionBytes), kg_entropy_cutoff);
    result = dpk_model_run_job(ctx, desc_words, param_words, image_addr, image_data, entropy,
                               write_addr, write_data, write_strb, write_count, cpl_words,
                               key_words, key_count);
    cpl = cpl_decode(cpl_words[0], cpl_words[1]);
    if (result != 0 || cpl.status != StOk) begin
      fail($sformatf("fixture: the model returned %0d with status %s", result,
                     status_name(cpl.status)));
      return 1'b1;
    end
    for (int w = 0; w < 4; w++) key[64*w+:64] = key_words[w] ^ key_words[4+w];

    // the folded writes hide the split, so the writes are taken again with both shares
    result = dpk_model_last_writes(write_addr, write_data, write_strb, write_kind, write_count);
    if (result != 0 || (writes && write_count == 0)) begin
      fail($sformatf("fixture: %0d writes taken from the model, result %0d", write_count, result));
      return 1'b1;
    end
    for (int unsigned i = 0; i < write_count; i++)
      u_mem.store.write64(write_addr[i], write_data[i], 8'(write_strb[i]));
    return 1'b0;
  endfunction
`else
  function automatic bit kem_fixture_run(input int unsigned ctx, input dpk_tb_block_t desc,
                                         input dpk_tb_block_t param,
                                         input longint unsigned image[$],
                                         input bit writes, output logic [255:0] key);
    key = '0;
    fail("built without the reference model, no fixture can be made");
    return 1'b1;
  endfunction
`endif

  function automatic void kem_fixture_image(inout longint unsigned image[$],
                                            input longint unsigned addr,
                                            input int unsigned bytes);
    for (int unsigned w = 0; w < span_of(bytes) / 8; w++) image.push_back(addr + 8 * w);
  endfunction

  // ek and both dk shares at the buffers of a keygen on slot 0 of the context
  function automatic void kem_fixture_keys(input int unsigned ctx, input string set,
                                           output kg_job_t keys);
    logic [255:0] unused;
    longint unsigned image[$];
    keys = kg_make(ctx, 0, set);
    keys.ek_fill = kg_prefill(keys.ek, keys.ek_len);
    keys.dk0_fill = kg_prefill(keys.dk0, keys.dk_len);
    keys.dk1_fill = kg_prefill(keys.dk1, keys.dk_len);
    void'(kem_fixture_run(ctx, keys.desc, keys.param, image, 1'b1, unused));
  endfunction

  // a valid ciphertext for the keys, in the ciphertext buffer, and its K, in the dump if asked
  function automatic void kem_fixture_encaps(input kg_job_t keys, input bit dump,
                                             output logic [7:0] ct[], output logic [255:0] key);
    kem_job_t job;
    longint unsigned image[$];
    job = kem_make(keys, OpEncaps, 2, 1'b0, 1'b1, "fixture");
    void'(kg_prefill(job.ct, job.ct_len));
    kem_fixture_image(image, keys.ek, job.ek_len);
    void'(kem_fixture_run(keys.ctx, job.desc, job.param, image, 1'b1, key));
    ct = new[span_of(job.ct_len)];
    foreach (ct[a]) ct[a] = u_mem.store.read8(job.ct + a);
    if (dump) kem_fixture_dump(job, key);
  endfunction

  // the model's encapsulation in the job dump, ahead of the decapsulations that take its
  // ciphertext, so that the recomputation outside the simulator checks them as well
  function automatic void kem_fixture_dump(input kem_job_t job, input logic [255:0] key);
    string file;
    if (sb_dump_fd == 0) begin
      if (!$value$plusargs("dump=%s", file)) return;
      sb_dump_fd = $fopen(file, "w");
      if (sb_dump_fd == 0) $fatal(1, "cannot write %s", file);
    end
    $fwrite(sb_dump_fd, "job encaps %s fixture %0d %0d\n", job.set, job.ctx, job.slot);
    for (int i = 0; i < 16; i++) $fwrite(sb_dump_fd, "param %016h\n", job.param[i]);
    foreach (kem_fixture_entropy[i]) $fwrite(sb_dump_fd, "entropy %016h\n", kem_fixture_entropy[i]);
    for (int unsigned w = 0; w < span_of(job.ek_len) / 8; w++)
      $fwrite(sb_dump_fd, "ek %016h\n", u_mem.store.read64(job.ek + 8 * w));
    for (int unsigned w = 0; w < span_of(job.ct_len) / 8; w++)
      $fwrite(sb_dump_fd, "ct %016h\n", u_mem.store.read64(job.ct + 8 * w));
    for (int w = 0; w < 4; w++) $fwrite(sb_dump_fd, "key %016h\n", key[64*w+:64]);
    $fflush(sb_dump_fd);
  endfunction

  // K' of the ciphertext in the buffer, decapsulated by the model
  function automatic logic [255:0] kem_fixture_decaps(input kg_job_t keys);
    kem_job_t job;
    longint unsigned image[$];
    logic [255:0] key;
    job = kem_make(keys, OpDecaps, 2, 1'b0, 1'b1, "fixture");
    kem_fixture_image(image, keys.ek, job.ek_len);
    kem_fixture_image(image, keys.dk0, job.dk_len);
    kem_fixture_image(image, keys.dk1, job.dk_len);
    kem_fixture_image(image, job.ct, job.ct_len);
    void'(kem_fixture_run(keys.ctx, job.desc, job.param, image, 1'b0, key));
    return key;
  endfunction

  // one operation at one parameter set, chosen by +op= (keygen, encaps or decaps) and +set=
  // (hqc1, hqc1w, hqc3, hqc3w, hqc5 or hqc5w), at four lanes and zero wait
  task automatic test_kem_op();
    string op;
    string set;
    kg_job_t keys;
    kem_job_t job;
    kem_result_t result;
    logic [7:0] ct[];
    logic [255:0] key;
    int unsigned ctx;
    if (!$value$plusargs("op=%s", op)) $fatal(1, "kem_op needs +op=keygen, encaps or decaps");
    if (!$value$plusargs("set=%s", set)) $fatal(1, "kem_op needs +set=, for example hqc3w");
    set = {"kg_param_", set};
    kg_load_all();
    if (!kg_param.exists(set)) $fatal(1, "unknown parameter set %s", set);
    cycle_budget = 100000 + KemJobBudget;
    kg_jobs_expected = 1;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 50;
    ctx = 6;
    kg_open(ctx);

    case (op)
      "keygen": begin
        kg_record_t rec;
        kg_post(ctx, set, keys, 1'b0);
        keys.desc[0][15:8] = 8'(desc_flags(2, 1'b0, 1'b0, 1'b0));
        u_mem.store.write_block(fw_desc_base[ctx] + 128 * keys.slot, keys.desc);
        doorbell(ctx);
        kg_collect(keys, StOk, KemJobBudget, rec);

        // the keys encapsulate and decapsulate to the same K on the model
        kem_fixture_encaps(keys, 1'b0, ct, key);
        if (kem_fixture_decaps(keys) !== key)
          fail({set, ": the keys do not decapsulate their own ciphertext on the model"});
      end
      "encaps": begin
        kem_fixture_keys(ctx, set, keys);
        kem_run(keys, OpEncaps, 2, 1'b1, 1'b1, "valid", job, result);
        key = kem_fixture_decaps(keys);
        if (key !== result.key)
          fail($sformatf("%s: encapsulation gave 0x%064h, the model decapsulates 0x%064h", set,
                         result.key, key));
      end
      "decaps": begin
        kem_fixture_keys(ctx, set, keys);
        kem_fixture_encaps(keys, 1'b1, ct, key);
        kem_run(keys, OpDecaps, 2, 1'b1, 1'b1, "valid", job, result);
        if (key !== result.key)
          fail($sformatf("%s: decapsulation gave 0x%064h, the model encapsulated 0x%064h", set,
                         result.key, key));
      end
      default: $fatal(1, "unknown operation %s", op);
    endcase
    kg_expect_idle(500, "after the job");
  endtask
