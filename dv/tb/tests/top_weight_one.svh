  localparam string WeightOneSet = "top_param_weight_one";
  localparam int unsigned WeightOneModes = 6;

  task automatic weight_one_load();
    kg_load(WeightOneSet, 1200, 1, 3, 3, 1, 1, 3);
  endtask

  function automatic string weight_one_mode(input int unsigned lanes_log2, input bit hiding);
    return $sformatf("%0d lane%s%s", 1 << lanes_log2, lanes_log2 == 0 ? "" : "s",
                     hiding ? " with hiding" : "");
  endfunction

  // key generation on the block, the descriptor flags set before the doorbell
  task automatic weight_one_keygen(input int unsigned ctx, input int unsigned lanes_log2,
                                   input bit hiding, output kg_job_t keys);
    kg_record_t rec;
    kg_post(ctx, WeightOneSet, keys, 1'b0);
    keys.desc[0][15:8] = 8'(desc_flags(lanes_log2, hiding, 1'b0, 1'b0));
    u_mem.store.write_block(fw_desc_base[ctx] + 128 * keys.slot, keys.desc);
    doorbell(ctx);
    kg_collect(keys, StOk, KgJobBudget, rec);
  endtask

  // an encapsulation, or a decapsulation of ct with the tamper class applied in memory
  task automatic weight_one_kem(input kg_job_t keys, input int unsigned opcode,
                                input int unsigned lanes_log2, input bit hiding,
                                input logic [7:0] ct[], input int unsigned tamper,
                                output logic [7:0] ct_out[], output kem_result_t result);
    kem_job_t job;
    kg_record_t rec;
    kem_hiding = hiding;
    job = kem_make(keys, opcode, lanes_log2, 1'b1, 1'b1, kem_tamper_name(tamper));
    kem_hiding = 1'b0;
    if (opcode == OpDecaps) begin
      foreach (ct[a]) u_mem.store.bytes[job.ct+a] = ct[a];
      kem_tamper(job, tamper);
    end
    kem_post(job);
    kem_collect(job, StOk, rec, result);
    ct_out = new[span_of(job.ct_len)];
    foreach (ct_out[a]) ct_out[a] = u_mem.store.read8(job.ct + a);
  endtask

  function automatic void weight_one_agreed(input int unsigned mark, input int unsigned jobs);
`ifdef DPK_MODEL
    if (sb_jobs_agreed - mark != jobs)
      fail($sformatf("%0d of %0d jobs agree with the model", sb_jobs_agreed - mark, jobs));
`else
    fail("the weight-one tests compare every job with the reference model, which this build lacks");
`endif
  endfunction

  // Key generation on 1, 2 and 4 lanes, each without and with hiding. The model must also
  // decapsulate its own encapsulation under every key pair, which fails when y or x was drawn
  // from other samples than the model draws.
  task automatic test_weight_one_keygen();
    kg_job_t keys;
    logic [7:0] ct[];
    logic [255:0] key;
    int unsigned mark;
    weight_one_load();
    cycle_budget = 100000 + WeightOneModes * KgJobBudget;
    kg_jobs_expected = WeightOneModes;
    mark = sb_jobs_agreed;
    for (int unsigned mode = 0; mode < WeightOneModes; mode++) begin
      int unsigned ctx;
      int unsigned lanes_log2;
      bit hiding;
      string what;
      ctx = 1 + 2 * mode;
      lanes_log2 = mode % 3;
      hiding = mode >= 3;
      what = $sformatf("key generation on %s", weight_one_mode(lanes_log2, hiding));
      kg_open(ctx);
      weight_one_keygen(ctx, lanes_log2, hiding, keys);
      kg_expect_ctx(ctx, 1'b1, 1'b0, StOk, 1, what);

      kem_fixture_encaps(keys, 1'b0, ct, key);
      if (kem_fixture_decaps(keys) !== key)
        fail({what, ": the model does not decapsulate its own ciphertext under these keys"});
    end
    weight_one_agreed(mark, WeightOneModes);
    kg_expect_idle(500, "after the last job");
    kg_finish();
  endtask

  // Encapsulation and decapsulation on the block, first under keys and a ciphertext that the
  // model made, then under keys that the block made itself.
  task automatic test_weight_one_kem();
    // The u padding class needs a padding bit, which n = 1200 lacks, and the class beyond the
    // radius rewrites more bytes than v holds at delta = 1, so the other three classes run.
    int unsigned tampers[3] = '{1, 2, 3};
    kg_job_t keys;
    kem_result_t result;
    kem_result_t encaps;
    logic [7:0] model_ct[];
    logic [7:0] block_ct[];
    logic [7:0] unused[];
    logic [255:0] model_key;
    logic [255:0] key;
    int unsigned mark;
    int unsigned ctx;
    weight_one_load();
    cycle_budget = 100000 + KgJobBudget + 10 * KemJobBudget;
    kg_jobs_expected = 6 + 4;
    u_key.cfg.ready_pct = 50;
    mark = sb_jobs_agreed;

    // model's keys and ciphertext
    ctx = 6;
    kg_open(ctx);
    kem_fixture_keys(ctx, WeightOneSet, keys);
    kem_fixture_encaps(keys, 1'b1, model_ct, model_key);

    weight_one_kem(keys, OpDecaps, 2, 1'b0, model_ct, 0, unused, result);
    if (result.key !== model_key)
      fail($sformatf("valid ciphertext of the model: K' 0x%064h, the model encapsulated 0x%064h",
                     result.key, model_key));
    foreach (tampers[i]) begin
      weight_one_kem(keys, OpDecaps, i, i == 1, model_ct, tampers[i], unused, result);
      if (result.key === model_key)
        fail({kem_tamper_name(tampers[i]), " of the model's ciphertext returned K"});
    end

    weight_one_kem(keys, OpEncaps, 1, 1'b1, model_ct, 0, block_ct, encaps);
    key = kem_fixture_decaps(keys);
    if (key !== encaps.key)
      fail($sformatf("encapsulation gave 0x%064h, the model decapsulates 0x%064h", encaps.key,
                     key));
    weight_one_kem(keys, OpDecaps, 0, 1'b0, block_ct, 0, unused, result);
    kem_expect_same_key("block's ciphertext under the model's keys", encaps, result);

    // the block's own keys
    ctx = 11;
    kg_open(ctx);
    weight_one_keygen(ctx, 0, 1'b1, keys);
    weight_one_kem(keys, OpEncaps, 2, 1'b1, model_ct, 0, block_ct, encaps);
    weight_one_kem(keys, OpDecaps, 1, 1'b0, block_ct, 0, unused, result);
    kem_expect_same_key("block's keys and ciphertext", encaps, result);
    weight_one_kem(keys, OpDecaps, 2, 1'b1, block_ct, 3, unused, result);
    if (result.key === encaps.key) fail("tampered salt under the block's keys returned K");

    weight_one_agreed(mark, kg_jobs_expected);
    kg_expect_idle(500, "after the last job");
    kem_finish();
  endtask
