  // ciphertext classes, the valid one first and then the changes of kem_tamper and one more
  localparam int unsigned KemRejectClasses = 7;
  localparam int unsigned KemRejectRuns = 2 * KemRejectClasses - 1;
  localparam int unsigned KemRejectSalt = 3;
  localparam int unsigned KemRejectVRadius = 5;
  localparam int unsigned KemRejectUMessage = 6;

  // trace rows of the dense RAMs
  localparam int unsigned KemRamDenseFirst = 2;
  localparam int unsigned KemRamDenseLast = 5;

  function automatic string kem_reject_name(int unsigned tamper);
    return tamper == KemRejectUMessage ? "tamper_u_message" : kem_tamper_name(tamper);
  endfunction

  // every run of the test, the original at index 0
  kem_result_t kem_reject_results[KemRejectRuns];
  kem_ram_trace_t kem_reject_traces[KemRejectRuns][$];
  bit kem_reject_sweeps[KemRejectRuns][$];
  kem_burst_t kem_reject_bursts[KemRejectRuns][$];
  string kem_reject_labels[KemRejectRuns];

  // u rewritten with random bytes below n, so that v + u * y decodes to another m'. One byte of u
  // adds at most 8 * omega bits to v + u * y, spread over all Reed-Muller blocks, and the decoder
  // corrects them, so a single byte never changes m'.
  function automatic void kem_reject_u_message(input kem_job_t job);
    longint unsigned u;
    int unsigned n;
    u = job.ct + job.param[15][15:0];
    n = job.param[0][15:0];
    for (int unsigned b = 0; b < (n + 7) / 8; b++) begin
      logic [7:0] value;
      value = 8'($urandom);
      if (8 * b + 8 > n) value &= (8'h1 << (n % 8)) - 8'h1;
      u_mem.store.bytes[u+b] = value;
    end
  endfunction

  // a decapsulation after a reset on the scripted entropy words, kept as run
  // Scripted words handed over one at a time, each only once the block asks for one, so that no
  // word is left on offer when a job ends. In Verilator a word on offer when the next reset is
  // asserted trips the entropy port's stability assertion, which the simulator passes.
  bit kem_reject_paced = 1'b0;
  logic [63:0] kem_reject_words[$];

  always @(posedge clk)
    if (rst_n && kem_reject_paced && entropy_ready && !script_entropy_valid && kg_script.size() == 0
        && kem_reject_words.size() != 0)
      kg_script.push_back(kem_reject_words.pop_front());

  task automatic kem_reject_run(input kg_job_t keys, input logic [7:0] ct[],
                                input logic [63:0] words[$], input string label,
                                input int unsigned run);
    kem_job_t job;
    kg_record_t rec;
    if (kem_reject_paced) begin
      logic [63:0] none[$];
      kem_reject_words = words;
      kem_restart(keys.ctx, none);
    end else begin
      kem_restart(keys.ctx, words);
    end
    job = kem_make(keys, OpDecaps, 2, 1'b1, 1'b1, label);
    foreach (ct[a]) u_mem.store.bytes[job.ct+a] = ct[a];
    kem_trace.delete();
    kem_sweep.delete();
    kem_trace_on = 1'b1;
    kem_post(job);
    kem_collect(job, StOk, rec, kem_reject_results[run]);
    kem_trace_on = 1'b0;
    kem_reject_traces[run] = kem_trace;
    kem_reject_sweeps[run] = kem_sweep;
    kem_bursts(job, kem_reject_bursts[run]);
    kem_reject_labels[run] = label;
    if (kem_reject_results[run].entropy_words >= words.size())
      fail($sformatf("%s: the %0d scripted entropy words ran out", kem_what(job), words.size()));
  endtask

  // m' of a ciphertext and its valid twin, from the model
  function automatic void kem_reject_twin(input kg_job_t keys, input logic [7:0] ct[],
                                          output logic [7:0] message[32],
                                          output logic [7:0] twin[],
                                          output logic [255:0] twin_key);
`ifdef DPK_MODEL
    longint unsigned param_words[16];
    int unsigned ek_words;
    int unsigned dk_words;
    foreach (param_words[i]) param_words[i] = keys.param[i];
    ek_words = span_of(keys.param[13][47:32]) / 8;
    dk_words = span_of(keys.param[14][63:48]) / 8;
    for (int unsigned w = 0; w < ek_words; w++)
      dpk_model_twin_word(0, w, u_mem.store.read64(keys.ek + 8 * w));
    for (int unsigned w = 0; w < dk_words; w++)
      dpk_model_twin_word(1, w, u_mem.store.read64(keys.dk0 + 8 * w)
                          ^ u_mem.store.read64(keys.dk1 + 8 * w));
    for (int unsigned w = 0; w < ct.size() / 8; w++) begin
      logic [63:0] word;
      for (int b = 0; b < 8; b++) word[8*b+:8] = ct[8*w+b];
      dpk_model_twin_word(2, w, word);
    end
    twin = new[ct.size()];
    if (dpk_model_twin_run(param_words) != 0) begin
      fail("the model made no twin");
      return;
    end
    foreach (message[i]) message[i] = dpk_model_twin_message(i);
    for (int unsigned w = 0; w < ct.size() / 8; w++) begin
      logic [63:0] word;
      word = dpk_model_twin_ct(w);
      for (int b = 0; b < 8; b++) twin[8*w+b] = word[8*b+:8];
    end
    for (int w = 0; w < 4; w++) twin_key[64*w+:64] = dpk_model_twin_key(w);
`else
    fail("built without the reference model, no twin can be made");
`endif
  endfunction

  // Run b against run a, both on the same entropy words and port timing. Unless literal is set,
  // the dense RAM read addresses are left out in cycles where both runs are in a multiplier step.
  // Everything else must match in every cycle.
  function automatic void kem_reject_compare(input int unsigned a, input int unsigned b,
                                             input bit literal);
    string what;
    int unsigned skipped;
    int unsigned differ[KemRamPorts];
    int unsigned errors;
    int first;
    int unsigned first_port;
    what = $sformatf("%s against %s%s", kem_reject_labels[b], kem_reject_labels[a],
                     literal ? "" : " outside the dense reads of the sweeps");
    if (kem_reject_results[a].cycles != kem_reject_results[b].cycles
        || kem_reject_results[a].record_cycles != kem_reject_results[b].record_cycles)
      fail($sformatf("%s: %0d cycles from the doorbell (%0d in the record), against %0d (%0d)",
                     what, kem_reject_results[b].cycles, kem_reject_results[b].record_cycles,
                     kem_reject_results[a].cycles, kem_reject_results[a].record_cycles));
    if (kem_reject_results[a].entropy_words != kem_reject_results[b].entropy_words)
      fail($sformatf("%s: %0d entropy words, against %0d", what,
                     kem_reject_results[b].entropy_words, kem_reject_results[a].entropy_words));
    if (kem_reject_traces[a].size() != kem_reject_traces[b].size() || kem_reject_traces[a].size() == 0)
      fail($sformatf("%s: %0d and %0d cycles traced", what, kem_reject_traces[b].size(),
                     kem_reject_traces[a].size()));

    skipped = 0;
    errors = 0;
    first = -1;
    first_port = 0;
    foreach (differ[p]) differ[p] = 0;
    for (int i = 0; i < kem_reject_traces[a].size() && i < kem_reject_traces[b].size(); i++) begin
      kem_ram_trace_t ta;
      kem_ram_trace_t tb;
      bit sweep;
      ta = kem_reject_traces[a][i];
      tb = kem_reject_traces[b][i];
      if (kem_reject_sweeps[a][i] !== kem_reject_sweeps[b][i]) begin
        errors++;
        if (errors == 1)
          fail($sformatf("%s: the multiplier step is %0b in cycle %0d, against %0b", what,
                         kem_reject_sweeps[b][i], i, kem_reject_sweeps[a][i]));
      end
      sweep = !literal && kem_reject_sweeps[a][i] && kem_reject_sweeps[b][i];
      for (int p = 0; p < KemRamPorts; p++) begin
        bit dense_read;
        dense_read = sweep && p >= KemRamDenseFirst && p <= KemRamDenseLast
            && ta[p][16] === 1'b0 && tb[p][16] === 1'b0;
        if (dense_read ? ta[p][17:16] !== tb[p][17:16] : ta[p] !== tb[p]) begin
          differ[p]++;
          if (first < 0) begin
            first = i;
            first_port = p;
          end
        end else if (dense_read && ta[p] !== tb[p]) begin
          skipped++;
        end
      end
    end
    if (first >= 0) begin
      string counts;
      kem_ram_trace_t ta;
      kem_ram_trace_t tb;
      ta = kem_reject_traces[a][first];
      tb = kem_reject_traces[b][first];
      fail($sformatf("%s: RAM requests differ %0d cycles after the doorbell, first at %s (cs %b we %b address %0d, against cs %b we %b address %0d)",
                     what, first, kem_ram_port(first_port), tb[first_port][17],
                     tb[first_port][16], tb[first_port][15:0], ta[first_port][17],
                     ta[first_port][16], ta[first_port][15:0]));
      counts = "";
      for (int p = 0; p < KemRamPorts; p++)
        if (differ[p] != 0) counts = {counts, $sformatf(" %s %0d", kem_ram_port(p), differ[p])};
      $display("  cycles that differ by port:%s", counts);
    end

    if (kem_reject_bursts[a].size() != kem_reject_bursts[b].size())
      fail($sformatf("%s: %0d AXI requests, against %0d", what, kem_reject_bursts[b].size(),
                     kem_reject_bursts[a].size()));
    for (int i = 0; i < kem_reject_bursts[a].size() && i < kem_reject_bursts[b].size(); i++) begin
      kem_burst_t x;
      kem_burst_t y;
      x = kem_reject_bursts[a][i];
      y = kem_reject_bursts[b][i];
      if (x.offset != y.offset || x.write != y.write || x.id != y.id || x.addr != y.addr
          || x.beats != y.beats) begin
        fail($sformatf("%s: AXI request %0d is %s 0x%08h id %0d %0d beats at +%0d, against %s 0x%08h id %0d %0d beats at +%0d",
                       what, i, y.write ? "write" : "read", y.addr, y.id, y.beats, y.offset,
                       x.write ? "write" : "read", x.addr, x.id, x.beats, x.offset));
        break;
      end
    end
    $display("%s: %0d cycles, %0d AXI requests, %0d dense read addresses left out",
             what, kem_reject_traces[b].size(), kem_reject_bursts[b].size(), skipped);
  endfunction

  // rejection keys seen so far in the test, none of which may come again
  logic [255:0] kem_reject_keys[$];

  // c* of one class at run and its twin at run + 1, each against the valid run 0. A twin equal to
  // the valid ciphertext is run again only when rerun is set, and run 0 stands in for it otherwise.
  task automatic kem_reject_class(input kg_job_t keys, input kem_job_t job, input string set,
                                  input logic [7:0] valid_ct[], input logic [7:0] valid_message[32],
                                  input logic [63:0] words[$], input int unsigned c,
                                  input int unsigned run, input bit rerun);
    logic [7:0] ct[];
    logic [7:0] twin[];
    logic [7:0] message[32];
    logic [255:0] twin_key;
    string name;
    bit same_message;
    int unsigned twin_run;
    name = kem_reject_name(c);

    // c* built in the buffer at the layout offsets, then read back
    foreach (valid_ct[a]) u_mem.store.bytes[job.ct+a] = valid_ct[a];
    if (c == KemRejectUMessage) kem_reject_u_message(job);
    else kem_tamper(job, c);
    ct = new[valid_ct.size()];
    foreach (ct[a]) ct[a] = u_mem.store.read8(job.ct + a);
    if (ct == valid_ct) fail({name, ": the ciphertext is unchanged"});

    kem_reject_twin(keys, ct, message, twin, twin_key);
    same_message = message == valid_message;
    $display("%s %s: m' %s, twin %s the original", set, name,
             same_message ? "unchanged" : "changed", twin == valid_ct ? "equal to" : "differs from");
    if ((c == KemRejectVRadius || c == KemRejectUMessage) == same_message)
      fail($sformatf("%s: m' %s", name, same_message ? "unchanged" : "changed"));
    if ((c == KemRejectSalt || !same_message) == (twin == valid_ct))
      fail({name, ": the twin should ", c == KemRejectSalt || !same_message ? "differ from"
            : "equal", " the original"});

    kem_tamper_class = c;
    kem_reject_run(keys, ct, words, name, run);
    kem_tamper_class = 0;
    twin_run = 0;
    if (rerun || twin != valid_ct) begin
      twin_run = run + 1;
      kem_reject_run(keys, twin, words, {"twin_", name}, twin_run);
    end
    if (kem_reject_results[twin_run].key !== twin_key)
      fail($sformatf("%s: the twin gave 0x%064h, encapsulation of m' 0x%064h", name,
                     kem_reject_results[twin_run].key, twin_key));
    foreach (kem_reject_keys[k])
      if (kem_reject_results[run].key === kem_reject_keys[k])
        fail($sformatf("%s: the rejection key repeats an earlier key", name));
    kem_reject_keys.push_back(kem_reject_results[run].key);
    if (kem_reject_results[run].key === twin_key) fail({name, ": c* returned its twin's key"});

    kem_reject_compare(0, run, 1'b0);
    kem_reject_compare(twin_run, run, 1'b1);
  endtask

  // the valid ciphertext, then each tampered ciphertext and its valid twin, every run after a reset
  // on the same entropy words and port timing
  task automatic test_kem_reject_twin(input string set);
    kg_job_t keys;
    kem_job_t job;
    kem_result_t encaps;
    logic [63:0] words[$];
    logic [7:0] valid_ct[];
    logic [7:0] valid_message[32];
    int unsigned ctx;
    kg_load_all();
    kg_load_std();
    ctx = 10;
    cycle_budget = 100000 + KgJobBudget + (1 + KemRejectRuns) * (KemJobBudget + 100000);
    kg_jobs_expected = 2 + KemRejectRuns;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 100;
    kg_open(ctx);
    kem_keygen(ctx, set, keys);
    kem_run(keys, OpEncaps, 2, 1'b1, 1'b1, "valid", job, encaps);
    valid_ct = new[span_of(job.ct_len)];
    foreach (valid_ct[a]) valid_ct[a] = u_mem.store.read8(job.ct + a);
    for (int i = 0; i < KemDecapsWords; i++) words.push_back(kem_random_word());

    // the twin of the valid ciphertext is the ciphertext itself
    begin
      logic [7:0] twin[];
      logic [255:0] twin_key;
      kem_reject_twin(keys, valid_ct, valid_message, twin, twin_key);
      if (twin != valid_ct) fail("the model's twin of the valid ciphertext differs from it");
      if (twin_key !== encaps.key) fail("the model's twin of the valid ciphertext has another K");
    end
    kem_reject_run(keys, valid_ct, words, "valid", 0);
    kem_expect_same_key({set, " valid ciphertext"}, encaps, kem_reject_results[0]);

    kem_reject_keys = '{encaps.key};
    for (int unsigned c = 1; c < KemRejectClasses; c++)
      kem_reject_class(keys, job, set, valid_ct, valid_message, words, c, 2 * c - 1, 1'b1);

    $display("%s decapsulation, four lanes, zero wait: %0d cycles from the doorbell to the record's write response",
             set, kem_reject_results[0].cycles);
    kg_expect_idle(500, "after the last job");
  endtask

  // one tampered class, +class=1 to 6, on keys and a valid ciphertext that the model made: the
  // valid decapsulation, c* and its twin where that differs from the valid ciphertext
  task automatic test_kem_reject_one(input string set);
    kg_job_t keys;
    kem_job_t job;
    kem_result_t encaps;
    logic [63:0] words[$];
    logic [7:0] valid_ct[];
    logic [7:0] valid_message[32];
    int unsigned c;
    int unsigned ctx;
    if (!$value$plusargs("class=%d", c) || c == 0 || c >= KemRejectClasses)
      $fatal(1, "kem_reject_one needs +class=1 to %0d", KemRejectClasses - 1);
    kg_load_all();
    ctx = 10;
    cycle_budget = 100000 + 3 * (KemJobBudget + 100000);
    kg_jobs_expected = 2;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 100;
    kem_reject_paced = 1'b1;
    kg_open(ctx);
    kem_fixture_keys(ctx, set, keys);
    kem_fixture_encaps(keys, 1'b1, valid_ct, encaps.key);
    job = kem_make(keys, OpDecaps, 2, 1'b1, 1'b1, "valid");
    for (int i = 0; i < KemDecapsWords; i++) words.push_back(kem_random_word());

    begin
      logic [7:0] twin[];
      logic [255:0] twin_key;
      kem_reject_twin(keys, valid_ct, valid_message, twin, twin_key);
      if (twin != valid_ct) fail("the model's twin of the valid ciphertext differs from it");
      if (twin_key !== encaps.key) fail("the model's twin of the valid ciphertext has another K");
    end
    kem_reject_run(keys, valid_ct, words, "valid", 0);
    kem_expect_same_key({set, " valid ciphertext"}, encaps, kem_reject_results[0]);

    kem_reject_keys = '{encaps.key};
    kem_reject_class(keys, job, set, valid_ct, valid_message, words, c, 1, 1'b0);
    if (kem_reject_labels[2] != "") kg_jobs_expected++;
    kg_expect_idle(500, "after the last job");
  endtask
