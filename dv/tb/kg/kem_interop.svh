  // buffers of the placed key pairs and the supplied inputs, clear of the key generation and KEM
  // buffers of the same context
  localparam longint unsigned InteropOffEk = 64'hE000;
  localparam longint unsigned InteropOffDk0 = 64'hC400;
  localparam longint unsigned InteropOffDk1 = 64'hD400;
  localparam longint unsigned InteropOffMessage0 = 64'h6200;
  localparam longint unsigned InteropOffMessage1 = 64'h6300;
  localparam longint unsigned InteropOffSalt = 64'h6400;
  localparam int unsigned InteropModes = 6;
  localparam int unsigned InteropReportBytes = 4;

  typedef struct {
    string name;
    logic [63:0] ek[$];
    logic [63:0] dk[$];
    int unsigned first_cipher;
    int unsigned ciphers;
  } interop_pair_t;

  typedef struct {
    string name;
    logic [63:0] ct[$];
    logic [255:0] key;
    int unsigned key_words;
  } interop_cipher_t;

  string interop_set = "";
  string interop_run = "";
  int unsigned interop_modes = 1;
  int unsigned interop_engine_pairs = 0;
  interop_pair_t interop_pairs[$];
  interop_cipher_t interop_ciphers[$];
  int interop_fd = 0;

  // mode 0 is four lanes without hiding, then one and two lanes, then the same with hiding
  function automatic int unsigned interop_lanes(input int unsigned mode);
    return (2 + mode % InteropModes) % 3;
  endfunction

  function automatic bit interop_hiding(input int unsigned mode);
    return mode % InteropModes >= 3;
  endfunction

  function automatic string interop_mode_name(input int unsigned mode);
    return $sformatf("%0d-lane%s", 1 << interop_lanes(mode), interop_hiding(mode) ? "-hiding" : "");
  endfunction

  // the mode of job b of key pair a, so that each kind of job meets every mode across the pairs
  function automatic int unsigned interop_mode(input int unsigned a, input int unsigned b);
    return (a + b) % interop_modes;
  endfunction

  // case file
  task automatic interop_read(input string file);
    int fd;
    string line;
    string tag;
    string name;
    logic [63:0] word;
    interop_pair_t pair;
    interop_cipher_t cipher;
    bit pair_open;
    bit cipher_open;
    fd = $fopen(file, "r");
    if (fd == 0) $fatal(1, "cannot read %s", file);
    pair_open = 1'b0;
    cipher_open = 1'b0;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%s", tag) != 1) continue;
      if (tag == "ek" || tag == "dk" || tag == "ct" || tag == "key") begin
        if ($sscanf(line, "%s %h", tag, word) != 2) $fatal(1, "%s: bad line '%s'", file, line);
        if (tag == "ek" || tag == "dk") begin
          if (!pair_open || cipher_open) $fatal(1, "%s: %s word outside a key pair", file, tag);
          if (tag == "ek") pair.ek.push_back(word);
          else pair.dk.push_back(word);
        end else begin
          if (!cipher_open) $fatal(1, "%s: %s word outside a ciphertext", file, tag);
          if (tag == "ct") begin
            cipher.ct.push_back(word);
          end else begin
            if (cipher.key_words == 4) $fatal(1, "%s: K of more than four words", file);
            cipher.key[64*cipher.key_words+:64] = word;
            cipher.key_words++;
          end
        end
        continue;
      end
      if ($sscanf(line, "%s %s", tag, name) != 2) $fatal(1, "%s: bad line '%s'", file, line);
      if (tag == "cipher" || tag == "pair") begin
        if (cipher_open) interop_ciphers.push_back(cipher);
        cipher_open = 1'b0;
      end
      case (tag)
        "run": interop_run = name;
        "set": interop_set = name;
        "modes": interop_modes = name.atoi();
        "engine_pairs": interop_engine_pairs = name.atoi();
        "pair": begin
          if (pair_open) interop_pairs.push_back(pair);
          pair.name = name;
          pair.ek.delete();
          pair.dk.delete();
          pair.first_cipher = interop_ciphers.size();
          pair.ciphers = 0;
          pair_open = 1'b1;
        end
        "cipher": begin
          if (!pair_open) $fatal(1, "%s: ciphertext before any key pair", file);
          cipher.name = name;
          cipher.ct.delete();
          cipher.key = '0;
          cipher.key_words = 0;
          cipher_open = 1'b1;
          pair.ciphers++;
        end
        default: $fatal(1, "%s: unknown line '%s'", file, line);
      endcase
    end
    if (cipher_open) interop_ciphers.push_back(cipher);
    if (pair_open) interop_pairs.push_back(pair);
    $fclose(fd);
  endtask

  // every word count against the block's buffers
  function automatic void interop_expect_sizes(input string file);
    dpk_tb_block_t p;
    if (!kg_param_block.exists(interop_set)) $fatal(1, "%s: unknown parameter set '%s'", file,
                                                    interop_set);
    if (interop_modes == 0 || interop_modes > InteropModes)
      $fatal(1, "%s: %0d modes, 1 to %0d allowed", file, interop_modes, InteropModes);
    p = kg_param_block[interop_set];
    foreach (interop_pairs[i])
      if (interop_pairs[i].ek.size() != span_of(p[13][47:32]) / 8
          || interop_pairs[i].dk.size() != span_of(p[14][63:48]) / 8)
        $fatal(1, "%s: key pair %s has %0d ek and %0d dk words", file, interop_pairs[i].name,
               interop_pairs[i].ek.size(), interop_pairs[i].dk.size());
    foreach (interop_ciphers[i])
      if (interop_ciphers[i].ct.size() != span_of(p[15][63:48]) / 8
          || interop_ciphers[i].key_words != 4)
        $fatal(1, "%s: ciphertext %s has %0d words and %0d K words", file,
               interop_ciphers[i].name, interop_ciphers[i].ct.size(),
               interop_ciphers[i].key_words);
  endfunction

  task automatic interop_begin(input string run);
    string file;
    if (!$value$plusargs("interop_cases=%s", file)) $fatal(1, "%s needs +interop_cases=FILE",
                                                           test_name);
    kg_load_all();
    kg_load_std();
    interop_read(file);
    if (interop_run != run) $fatal(1, "%s holds cases of the %s run, not of %s", file,
                                   interop_run, run);
    interop_expect_sizes(file);
    if (interop_pairs.size() == 0 || interop_pairs.size() + interop_engine_pairs > NumCtx)
      $fatal(1, "%s: %0d key pairs and %0d engine key pairs", file, interop_pairs.size(),
             interop_engine_pairs);
    if (!$value$plusargs("interop_dump=%s", file)) $fatal(1, "%s needs +interop_dump=FILE",
                                                          test_name);
    interop_fd = $fopen(file, "w");
    if (interop_fd == 0) $fatal(1, "cannot write %s", file);
    u_key.cfg.ready_pct = 50;
  endtask

  // whole words of a buffer, or of two share buffers recombined, to the result file
  function automatic void interop_words(input string tag, input longint unsigned addr0,
                                        input longint unsigned addr1, input int unsigned bytes);
    for (int unsigned w = 0; w < span_of(bytes) / 8; w++)
      $fwrite(interop_fd, "%s %016h\n", tag, u_mem.store.read64(addr0 + 8 * w)
              ^ (addr1 != 0 ? u_mem.store.read64(addr1 + 8 * w) : 64'h0));
  endfunction

  function automatic logic [255:0] interop_key(input kem_job_t job);
    logic [255:0] key;
    for (int unsigned a = 0; a < KeyBytes; a++)
      key[8*a+:8] = u_mem.store.read8(job.key0 + a) ^ u_mem.store.read8(job.key1 + a);
    return key;
  endfunction

  // the package's ek in the ek buffer, the rest of its dk as two random shares
  function automatic kg_job_t interop_place(input int unsigned ctx, input interop_pair_t pair);
    kg_job_t keys;
    keys = kg_make(ctx, fw_desc_tail[ctx], interop_set);
    keys.ek = region(ctx) + InteropOffEk;
    keys.dk0 = region(ctx) + InteropOffDk0;
    keys.dk1 = region(ctx) + InteropOffDk1;
    foreach (pair.ek[w]) u_mem.store.write64(keys.ek + 8 * w, pair.ek[w]);
    foreach (pair.dk[w]) begin
      logic [63:0] share;
      share = kem_random_word();
      u_mem.store.write64(keys.dk0 + 8 * w, share);
      u_mem.store.write64(keys.dk1 + 8 * w, share ^ pair.dk[w]);
    end
    return keys;
  endfunction

  // seed_KEM at the end of the package's dk
  function automatic void interop_seed_kem(input interop_pair_t pair, output logic [7:0] seed[]);
    dpk_tb_block_t p;
    int unsigned offset;
    p = kg_param_block[interop_set];
    offset = p[14][47:32];
    seed = new[p[13][53:48]];
    foreach (seed[i]) begin
      logic [63:0] word;
      word = pair.dk[(offset+i)/8];
      seed[i] = word[8*((offset+i)%8)+:8];
    end
  endfunction

  // key generation at a mode, from seed_KEM in known-answer mode when one is given
  task automatic interop_keygen(input int unsigned ctx, input int unsigned mode,
                                input logic [7:0] seed_kem[], input string name,
                                output kg_job_t job);
    dpk_tb_cpl_t cpl;
    sb_job_t check;
    kg_record_t rec;
    longint unsigned image_addr[$];
    logic [63:0] image_data[$];
    int unsigned slot;
    int index;
    bit supplied;
    supplied = seed_kem.size() != 0;
    job = kg_make(ctx, fw_desc_tail[ctx], interop_set);
    job.desc[0][15:8] = 8'(desc_flags(interop_lanes(mode), interop_hiding(mode), 1'b0, 1'b0,
                                      supplied));
    u_mem.store.write_block(job.desc[1], job.param);
    job.ek_fill = kg_prefill(job.ek, job.ek_len);
    job.dk0_fill = kg_prefill(job.dk0, job.dk_len);
    job.dk1_fill = kg_prefill(job.dk1, job.dk_len);
    kg_write_ranges.push_back('{job.ek, job.ek + span_of(job.ek_len), 0});
    kg_write_ranges.push_back('{job.dk0, job.dk0 + span_of(job.dk_len), 0});
    kg_write_ranges.push_back('{job.dk1, job.dk1 + span_of(job.dk_len), 1});
    kg_read_ranges.push_back('{job.desc[1], job.desc[1] + 128, 0});
    if (supplied) begin
      int unsigned offset;
      offset = job.param[14][47:32];
      foreach (seed_kem[i]) begin
        logic [7:0] share;
        share = 8'($urandom);
        u_mem.store.bytes[job.dk0+offset+i] = share;
        u_mem.store.bytes[job.dk1+offset+i] = share ^ seed_kem[i];
      end
      kg_read_ranges.push_back('{job.dk0, job.dk0 + span_of(job.dk_len), 0});
      kg_read_ranges.push_back('{job.dk1, job.dk1 + span_of(job.dk_len), 1});
      for (int unsigned w = 0; w < span_of(job.dk_len) / 8; w++) begin
        image_addr.push_back(job.dk0 + 8 * w);
        image_data.push_back(u_mem.store.read64(job.dk0 + 8 * w));
        image_addr.push_back(job.dk1 + 8 * w);
        image_data.push_back(u_mem.store.read64(job.dk1 + 8 * w));
      end
    end
    job.posted = cycle;
    post(ctx, job.desc, slot, 1'b1);
    if (slot != job.slot) fail("descriptor slot bookkeeping");

    job.cpl_addr = fw_cpl_base[ctx] + 16 * fw_cpl_head[ctx];
    wait_cpl(ctx, cpl, KemJobBudget);
    index = kg_find_record(job.cpl_addr);
    if (index < 0) begin
      fail($sformatf("%s keygen %s: no record write to 0x%08h seen", interop_set, name,
                     job.cpl_addr));
      return;
    end
    rec = kg_records[index];
    kg_expect_zero_checked(job.cpl_addr);
    $display("%s keygen %s, %s, on context %0d slot %0d: status %s, %0d cycles, %0d entropy words",
             interop_set, name, interop_mode_name(mode), ctx, job.slot, status_name(cpl.status),
             cpl.cycles, rec.entropy_end - rec.entropy_start);

    check = kg_check_job(job, StOk, rec);
    check.image_addr = image_addr;
    check.image_data = image_data;
    check.what = $sformatf("%s keygen %s on context %0d slot %0d", interop_set, name, ctx,
                           job.slot);
    check.doorbell_to_record = rec.cycle - job.posted;
    check.dump_label = "";
    sb_check(check, cpl);
    kg_jobs_checked++;

    $fwrite(interop_fd, "job keygen %s %s %s\n", interop_set, name, interop_mode_name(mode));
    interop_words("ek", job.ek, 0, job.ek_len);
    interop_words("dk", job.dk0, job.dk1, job.dk_len);
    $fflush(interop_fd);
  endtask

  // the engine's ek and recombined dk against the package's, byte for byte
  function automatic void interop_expect_keys(input kg_job_t job, input interop_pair_t pair,
                                              input string what);
    int unsigned ek_errors;
    int unsigned dk_errors;
    ek_errors = 0;
    dk_errors = 0;
    for (int unsigned a = 0; a < job.ek_len; a++) begin
      logic [63:0] word;
      logic [7:0] value;
      word = pair.ek[a/8];
      value = u_mem.store.read8(job.ek + a);
      if (value !== word[8*(a%8)+:8]) begin
        ek_errors++;
        if (ek_errors <= InteropReportBytes)
          fail($sformatf("%s: ek byte %0d is 0x%02h, the package's 0x%02h", what, a, value,
                         word[8*(a%8)+:8]));
      end
    end
    for (int unsigned a = 0; a < job.dk_len; a++) begin
      logic [63:0] word;
      logic [7:0] value;
      word = pair.dk[a/8];
      value = u_mem.store.read8(job.dk0 + a) ^ u_mem.store.read8(job.dk1 + a);
      if (value !== word[8*(a%8)+:8]) begin
        dk_errors++;
        if (dk_errors <= InteropReportBytes)
          fail($sformatf("%s: dk byte %0d (byte %0d of the package's dk) is 0x%02h, the package's 0x%02h",
                         what, a, job.ek_len + a, value, word[8*(a%8)+:8]));
      end
    end
    if (ek_errors + dk_errors > InteropReportBytes)
      fail($sformatf("%s: %0d of %0d ek bytes and %0d of %0d dk bytes differ in all", what,
                     ek_errors, job.ek_len, dk_errors, job.dk_len));
    if (ek_errors + dk_errors == 0)
      $display("%s: ek and dk equal the package's, %0d bytes", what, job.ek_len + job.dk_len);
  endfunction

  // encapsulation on keys in memory, m and the salt supplied in known-answer mode
  task automatic interop_encaps(input kg_job_t keys, input int unsigned mode, input string name,
                                input bit supplied);
    kem_job_t job;
    kem_result_t result;
    kg_record_t rec;
    longint unsigned message0;
    longint unsigned message1;
    longint unsigned salt;
    int unsigned k;
    int unsigned salt_bytes;
    kem_hiding = interop_hiding(mode);
    job = kem_make(keys, OpEncaps, interop_lanes(mode), 1'b1, 1'b1, name);
    kem_hiding = 1'b0;
    k = job.param[2][15:8];
    salt_bytes = job.param[13][60:56];
    message0 = region(keys.ctx) + InteropOffMessage0;
    message1 = region(keys.ctx) + InteropOffMessage1;
    salt = region(keys.ctx) + InteropOffSalt;
    if (supplied) begin
      for (int unsigned w = 0; w < span_of(k) / 8; w++) begin
        logic [63:0] share;
        share = kem_random_word();
        u_mem.store.write64(message0 + 8 * w, share);
        u_mem.store.write64(message1 + 8 * w, share ^ kem_random_word());
      end
      for (int unsigned w = 0; w < span_of(salt_bytes) / 8; w++)
        u_mem.store.write64(salt + 8 * w, kem_random_word());
      job.desc[0][8+DescSuppliedBit] = 1'b1;
      job.desc[3] = message0;
      job.desc[4] = message1;
      job.desc[8] = salt;
      kem_image(job, message0, k);
      kem_image(job, message1, k);
      kem_image(job, salt, salt_bytes);
      kg_read_ranges.push_back('{message0, message0 + span_of(k), 0});
      kg_read_ranges.push_back('{message1, message1 + span_of(k), 1});
      kg_read_ranges.push_back('{salt, salt + span_of(salt_bytes), 0});
    end
    kem_post(job);
    kem_collect(job, StOk, rec, result);

    $fwrite(interop_fd, "job encaps %s %s %s\n", interop_set, name, interop_mode_name(mode));
    interop_words("ct", job.ct, 0, job.ct_len);
    interop_words("key", job.key0, job.key1, KeyBytes);
    if (supplied) begin
      interop_words("m", message0, message1, k);
      interop_words("salt", salt, 0, salt_bytes);
    end
    $fflush(interop_fd);
  endtask

  // decapsulation of a ciphertext of the package, whose K or K_bar is known
  task automatic interop_decaps(input kg_job_t keys, input int unsigned mode,
                                input string pair_name, input interop_cipher_t cipher);
    kem_job_t job;
    kem_result_t result;
    kg_record_t rec;
    logic [255:0] key;
    kem_hiding = interop_hiding(mode);
    job = kem_make(keys, OpDecaps, interop_lanes(mode), 1'b1, 1'b1,
                   {pair_name, "_", cipher.name});
    kem_hiding = 1'b0;
    foreach (cipher.ct[w]) u_mem.store.write64(job.ct + 8 * w, cipher.ct[w]);
    kem_post(job);
    kem_collect(job, StOk, rec, result);
    key = interop_key(job);
    if (key !== cipher.key)
      fail($sformatf("%s, %s: K is 0x%064h, the package's 0x%064h", kem_what(job),
                     interop_mode_name(mode), key, cipher.key));

    $fwrite(interop_fd, "job decaps %s %s %s %s\n", interop_set, pair_name, cipher.name,
            interop_mode_name(mode));
    interop_words("key", job.key0, job.key1, KeyBytes);
    $fflush(interop_fd);
  endtask

  // The package's key pairs: a known-answer key generation from each seed_KEM, the engine's
  // encapsulation plain and in known-answer mode, and the package's ciphertexts. Then the engine's
  // own key pairs for the package to encapsulate to.
  task automatic test_kem_interop();
    logic [7:0] none[];
    logic [31:0] ka_enable;
    kg_job_t keys;
    kg_job_t job;
    interop_begin("first");
    kg_jobs_expected = 3 * interop_pairs.size() + interop_ciphers.size() + interop_engine_pairs;
    cycle_budget = 100000 + kg_jobs_expected * KemJobBudget;
    ka_enable = '0;
    foreach (interop_pairs[p]) ka_enable[p] = 1'b1;
    reg_write(KaCtrlAddr, ka_enable);

    foreach (interop_pairs[p]) begin
      logic [7:0] seed_kem[];
      kg_open(p);
      interop_seed_kem(interop_pairs[p], seed_kem);
      interop_keygen(p, interop_mode(p, 0), seed_kem, {"ka_", interop_pairs[p].name}, job);
      interop_expect_keys(job, interop_pairs[p], $sformatf("%s known-answer keygen %s",
                                                           interop_set, interop_pairs[p].name));
      keys = interop_place(p, interop_pairs[p]);
      interop_encaps(keys, interop_mode(p, 1), interop_pairs[p].name, 1'b0);
      interop_encaps(keys, interop_mode(p, 2), {"ka_", interop_pairs[p].name}, 1'b1);
      for (int unsigned c = 0; c < interop_pairs[p].ciphers; c++)
        interop_decaps(keys, interop_mode(p, 3 + c), interop_pairs[p].name,
                       interop_ciphers[interop_pairs[p].first_cipher+c]);
    end

    for (int unsigned e = 0; e < interop_engine_pairs; e++) begin
      int unsigned ctx;
      ctx = interop_pairs.size() + e;
      kg_open(ctx);
      interop_keygen(ctx, interop_mode(e, 0), none, $sformatf("engine%0d", e), job);
    end
    kg_expect_idle(500, "after the last job");
    $fclose(interop_fd);
  endtask

  // the engine's key pairs of the first run, with the package's ciphertexts under them
  task automatic test_kem_interop_back();
    kg_job_t keys;
    interop_begin("back");
    kg_jobs_expected = interop_ciphers.size();
    cycle_budget = 100000 + kg_jobs_expected * KemJobBudget;
    foreach (interop_pairs[p]) begin
      kg_open(p);
      keys = interop_place(p, interop_pairs[p]);
      for (int unsigned c = 0; c < interop_pairs[p].ciphers; c++)
        interop_decaps(keys, interop_mode(p, 1 + c), interop_pairs[p].name,
                       interop_ciphers[interop_pairs[p].first_cipher+c]);
    end
    kg_expect_idle(500, "after the last job");
    $fclose(interop_fd);
  endtask
