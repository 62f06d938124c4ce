`ifndef DPK_NETLIST
  // steps of a key generation that take entropy words, by their unit enables
  localparam dpk_unit_vec_t StallReseedUnits = dpk_unit_vec_t'(1 << UnitPrng);
  localparam dpk_unit_vec_t StallDrawUnits = dpk_unit_vec_t'((1 << UnitPrng) | (1 << UnitRoute));
  localparam int unsigned StallPhaseReseed = 0;
  localparam int unsigned StallPhaseDraw = 1;
  localparam int unsigned StallPhaseSweep = 2;
  // words already taken may still be written a few cycles into a stall
  localparam int unsigned StallSettle = 32;
  localparam int unsigned ReseedReportLimit = 8;
  localparam int unsigned QueueJobBudget = 1000000;

  logic stall_in_reseed;
  logic stall_in_draw;
  logic stall_in_sweep;

  assign stall_in_reseed = dut.seq_all_unit_en === StallReseedUnits;
  assign stall_in_draw = dut.seq_all_unit_en === StallDrawUnits;
  assign stall_in_sweep = dut.seq_all_unit_en[UnitMul] === 1'b1;

  function automatic string stall_phase_name(input int unsigned phase);
    case (phase)
      StallPhaseReseed: return "reseed";
      StallPhaseDraw: return "draw";
      default: return "sweep";
    endcase
  endfunction

  // reseeds of the running job against its chunk and step boundaries
  typedef struct {
    longint unsigned start;
    longint unsigned stop;
    bit done;
    int unsigned ahead_words;
    longint unsigned ahead_steps;
    int unsigned reseeds;
    int unsigned due_boundaries;
    int unsigned plain_boundaries;
    int unsigned open_boundaries;
    int unsigned due_mid;
    int unsigned ready_cycles;
    int unsigned stall_cycles;
    longint unsigned advances_after;
    longint unsigned taps[MaxLanes];
  } reseed_run_t;

  bit reseed_watch = 1'b0;
  int unsigned reseed_limit_job = 0;
  int unsigned reseed_bound_job = 0;
  int unsigned reseed_errors = 0;
  reseed_run_t reseed_runs[$];
  reseed_run_t reseed_now;

  // PRNG steps since the last run of entropy words opened, and the count at which it opened
  longint unsigned reseed_steps = 0;
  longint unsigned reseed_steps_open = 0;
  bit reseed_words_open = 1'b0;
  int unsigned reseed_words = 0;
  int unsigned reseed_ahead = 0;

  // sweep in progress and what must follow its last chunk boundary
  localparam int unsigned ReseedExpectNone = 0;
  localparam int unsigned ReseedExpectWords = 1;
  localparam int unsigned ReseedExpectDraw = 2;
  bit reseed_sweep = 1'b0;
  bit reseed_drawn = 1'b0;
  bit reseed_at_boundary = 1'b0;
  int unsigned reseed_expect = ReseedExpectNone;
  longint unsigned reseed_boundary_steps = 0;
  int unsigned reseed_sweep_reseeds = 0;
  int unsigned reseed_opened = 0;

  // step outside the multiplier, by its unit enables and program counter
  int unsigned reseed_step_id = 0;
  bit reseed_step_drew = 1'b0;
  int unsigned reseed_step_words = 0;
  bit reseed_step_due = 1'b0;

  // one-cycle events for the cover points
  logic reseed_due_mid_event = 1'b0;
  logic reseed_chunk_event = 1'b0;
  logic reseed_zero_event = 1'b0;

  function automatic void reseed_error(input string what);
    reseed_errors++;
    if (reseed_errors <= ReseedReportLimit) fail($sformatf("cycle %0d: %s", cycle, what));
    else tb_errors++;
  endfunction

  always @(posedge clk) begin
    reseed_due_mid_event = 1'b0;
    reseed_chunk_event = 1'b0;
    reseed_zero_event = 1'b0;
    if (!rst_n) begin
      reseed_sweep = 1'b0;
      reseed_words_open = 1'b0;
      reseed_expect = ReseedExpectNone;
    end else begin
      logic word;
      logic opening;
      logic step;
      logic drawn;
      logic boundary;
      logic advance;
      logic ended;
      int unsigned step_id;
      word = entropy_valid === 1'b1 && entropy_ready === 1'b1;
      opening = word && !reseed_words_open;
      step = dut.u_prng.step_draw === 1'b1;
      drawn = dut.mul_prng_draw === 1'b1 && dut.prng_mul_valid === 1'b1;
      boundary = dut.mul_prng_boundary === 1'b1;
      advance = dut.u_mul.u_p4_chk.ctrl_advance === 1'b1;
      step_id = {dut.seq_all_unit_en, 8'(dut.u_seq.pc_q)};

      if (!reseed_sweep && dut.seq_all_unit_en[UnitMul] === 1'b1
          && dut.seq_all_start[UnitMul] === 1'b1) begin
        reseed_now = '{default: 0};
        reseed_now.start = cycle;
        reseed_sweep = 1'b1;
        reseed_drawn = 1'b0;
        reseed_at_boundary = 1'b1;
        reseed_expect = ReseedExpectNone;
        reseed_sweep_reseeds = 0;
      end

      if (reseed_sweep) begin
        if (entropy_ready === 1'b1) reseed_now.ready_cycles++;
        if (entropy_ready === 1'b1 && entropy_valid !== 1'b1) reseed_now.stall_cycles++;

        // a due reseed must open at this boundary, and no other may; a step in the boundary's
        // own cycle leaves the count one way or the other, so that case is not judged
        if (boundary) begin
          reseed_at_boundary = 1'b1;
          reseed_boundary_steps = reseed_steps;
          if (reseed_limit_job == 0 || reseed_steps + (step ? 1 : 0) < reseed_limit_job) begin
            reseed_expect = ReseedExpectDraw;
            reseed_now.plain_boundaries++;
          end else if (reseed_steps >= reseed_limit_job) begin
            reseed_expect = ReseedExpectWords;
            reseed_now.due_boundaries++;
          end else begin
            reseed_expect = ReseedExpectNone;
            reseed_now.open_boundaries++;
          end
        end

        if (opening && reseed_drawn) begin
          if (!reseed_at_boundary && reseed_watch)
            reseed_error($sformatf("reseed opened between chunk boundaries, %0d steps after the %s",
                                   reseed_steps, "last reseed"));
          else if (reseed_expect == ReseedExpectDraw && reseed_watch)
            reseed_error($sformatf("reseed opened at a chunk boundary after %0d steps, limit %0d",
                                   reseed_boundary_steps, reseed_limit_job));
          reseed_now.reseeds++;
          reseed_sweep_reseeds++;
          reseed_opened++;
          reseed_chunk_event = reseed_at_boundary;
        end
        if (word) reseed_expect = ReseedExpectNone;

        if (drawn) begin
          if (reseed_expect == ReseedExpectWords && reseed_watch)
            reseed_error($sformatf("reseed due at the chunk boundary after %0d steps %s",
                                   reseed_boundary_steps,
                                   $sformatf("(limit %0d) not taken before the next draw",
                                             reseed_limit_job)));
          if (reseed_words_open && reseed_words % PrngSeedWords != 0 && reseed_watch)
            reseed_error($sformatf("multiplier drew after %0d words of a reseed", reseed_words));

          // the first draw shows whether a reseed came ahead of the multiplication
          if (!reseed_drawn) begin
            reseed_drawn = 1'b1;
            reseed_now.ahead_words = reseed_ahead;
            reseed_now.ahead_steps = reseed_ahead != 0 ? reseed_steps_open : reseed_steps;
            if (reseed_watch) begin
              if (reseed_ahead != 0 && reseed_ahead != PrngSeedWords)
                reseed_error($sformatf("%0d entropy words ahead of the multiplication",
                                       reseed_ahead));
              if (reseed_limit_job == 0 && reseed_ahead != 0)
                reseed_error("reseed ahead of the multiplication at RESEED_LIMIT 0");
              if (reseed_limit_job != 0 && reseed_ahead == 0
                  && reseed_steps + reseed_bound_job > reseed_limit_job)
                reseed_error($sformatf("no reseed ahead of the multiplication after %0d %s %0d",
                                       reseed_steps, "steps, bound", reseed_bound_job));
              if (reseed_limit_job != 0 && reseed_ahead != 0
                  && reseed_steps_open + reseed_bound_job <= reseed_limit_job)
                reseed_error($sformatf("reseed ahead of the multiplication after only %0d steps",
                                       reseed_steps_open));
            end
          end
          reseed_expect = ReseedExpectNone;
          reseed_at_boundary = 1'b0;
        end

        if (advance) begin
          if (dut.prng_mul_valid !== 1'b1 && reseed_watch)
            reseed_error("multiplier advanced without its randomness field");
          for (int r = 0; r < MaxLanes; r++)
            if (dut.u_mul.u_p4_chk.ctrl_lane[r] === 1'b1) reseed_now.taps[r]++;
          if (reseed_now.reseeds != 0) reseed_now.advances_after++;
        end
        if (step && !boundary && reseed_limit_job != 0
            && reseed_steps + 1 == reseed_limit_job) begin
          reseed_now.due_mid++;
          reseed_due_mid_event = 1'b1;
        end

        ended = dut.all_seq_done[UnitMul] === 1'b1
            || (dut.seq_all_unit_en[UnitMul] === 1'b1 && dut.seq_all_clear[UnitMul] === 1'b1);
        if (ended) begin
          reseed_now.stop = cycle;
          reseed_now.done = dut.all_seq_done[UnitMul] === 1'b1;
          reseed_runs.push_back(reseed_now);
          reseed_sweep = 1'b0;
          reseed_expect = ReseedExpectNone;
          reseed_zero_event = reseed_now.done && reseed_limit_job == 0
              && u_entropy.cfg.valid_pct == 0;
        end
      end

      // outside the multiplier a reseed opens where the sequencer changes steps, and only there
      if (dut.seq_all_unit_en[UnitMul] !== 1'b1) begin
        if (step_id != reseed_step_id) begin
          reseed_step_id = step_id;
          reseed_step_drew = 1'b0;
          reseed_step_words = 0;
          reseed_step_due = reseed_limit_job != 0 && reseed_steps >= reseed_limit_job;
        end
        if (step && reseed_step_words != 0 && reseed_watch)
          reseed_error($sformatf("reseed of %0d words inside one step %s", reseed_step_words,
                                 $sformatf("(unit enables 0x%03h, pc %0d)", dut.seq_all_unit_en,
                                           dut.u_seq.pc_q)));
        if (step && reseed_step_due && reseed_watch)
          reseed_error($sformatf("reseed due after %0d steps not taken at the step boundary %s",
                                 reseed_steps, $sformatf("(unit enables 0x%03h, pc %0d)",
                                                         dut.seq_all_unit_en, dut.u_seq.pc_q)));
        if (word) reseed_step_due = 1'b0;
        if (word && reseed_step_drew) reseed_step_words++;
        if (step) begin
          reseed_step_drew = 1'b1;
          reseed_step_words = 0;
          reseed_step_due = 1'b0;
        end
      end else begin
        reseed_step_id = 0;
        reseed_step_drew = 1'b0;
        reseed_step_words = 0;
        reseed_step_due = 1'b0;
      end

      // steps counted as RESEED_LIMIT counts them, restarted by each run of entropy words
      if (opening) begin
        reseed_steps_open = reseed_steps;
        reseed_steps = 0;
        reseed_words = 0;
      end
      if (word) begin
        reseed_words_open = 1'b1;
        reseed_words++;
        reseed_ahead++;
      end
      if (step) begin
        reseed_words_open = 1'b0;
        reseed_steps++;
        reseed_ahead = 0;
      end
    end
  end

  // the job's snapshot of RESEED_LIMIT and the bound of its multiplications
  function automatic void reseed_arm(input int unsigned limit, input int unsigned bound);
    reseed_limit_job = limit;
    reseed_bound_job = bound;
  endfunction

  function automatic void reseed_print(input string what, input reseed_run_t run);
    $display("%s: sweep of %0d cycles, %0d words ahead after %0d steps, %0d reseeds in it, %s",
             what, run.stop - run.start, run.ahead_words, run.ahead_steps, run.reseeds,
             $sformatf("chunk boundaries %0d due, %0d not due, %0d not judged, %0d %s, %0d %s",
                       run.due_boundaries, run.plain_boundaries, run.open_boundaries,
                       run.due_mid, "limits reached mid-chunk", run.advances_after,
                       "advances after the first reseed"));
    $display("%s: entropy wanted in %0d cycles of the sweep, withheld in %0d, %s %0d %0d %0d %0d",
             what, run.ready_cycles, run.stall_cycles, "P4 taps", run.taps[0], run.taps[1],
             run.taps[2], run.taps[3]);
  endfunction

  // RAM words and staged shares of the datapath, in a fixed order
  function automatic logic [63:0] stall_dense_word(input int unsigned lane, input int unsigned a);
    int unsigned row;
    row = a % 256;
    case (4 * lane + a / 256)
      0: return dut.g_dense[0].u_dense.g_banked.g_bank[0].u_macro.mem[row];
      1: return dut.g_dense[0].u_dense.g_banked.g_bank[1].u_macro.mem[row];
      2: return dut.g_dense[0].u_dense.g_banked.g_bank[2].u_macro.mem[row];
      3: return dut.g_dense[0].u_dense.g_banked.g_bank[3].u_macro.mem[row];
      4: return dut.g_dense[1].u_dense.g_banked.g_bank[0].u_macro.mem[row];
      5: return dut.g_dense[1].u_dense.g_banked.g_bank[1].u_macro.mem[row];
      6: return dut.g_dense[1].u_dense.g_banked.g_bank[2].u_macro.mem[row];
      7: return dut.g_dense[1].u_dense.g_banked.g_bank[3].u_macro.mem[row];
      8: return dut.g_dense[2].u_dense.g_banked.g_bank[0].u_macro.mem[row];
      9: return dut.g_dense[2].u_dense.g_banked.g_bank[1].u_macro.mem[row];
      10: return dut.g_dense[2].u_dense.g_banked.g_bank[2].u_macro.mem[row];
      11: return dut.g_dense[2].u_dense.g_banked.g_bank[3].u_macro.mem[row];
      12: return dut.g_dense[3].u_dense.g_banked.g_bank[0].u_macro.mem[row];
      13: return dut.g_dense[3].u_dense.g_banked.g_bank[1].u_macro.mem[row];
      14: return dut.g_dense[3].u_dense.g_banked.g_bank[2].u_macro.mem[row];
      default: return dut.g_dense[3].u_dense.g_banked.g_bank[3].u_macro.mem[row];
    endcase
  endfunction

  localparam int unsigned StallStores = KgSecretRams + MaxLanes + 1;

  function automatic string stall_store_name(input int unsigned store);
    if (store < KgSecretRams) return kg_ram_name(store);
    if (store < KgSecretRams + MaxLanes) return $sformatf("dense RAM of lane %0d",
                                                         store - KgSecretRams);
    return "staged shares and result copy";
  endfunction

  function automatic void stall_snapshot(output kg_ram_word_t words[$],
                                         output int unsigned store[$]);
    words.delete();
    store.delete();
    for (int unsigned ram = 0; ram < KgSecretRams; ram++)
      for (int unsigned a = 0; a < kg_ram_depth(ram); a++) begin
        words.push_back(kg_ram_word(ram, a));
        store.push_back(ram);
      end
    for (int unsigned lane = 0; lane < MaxLanes; lane++)
      for (int unsigned a = 0; a < DenseDepth; a++) begin
        words.push_back(kg_ram_word_t'(stall_dense_word(lane, a)));
        store.push_back(KgSecretRams + lane);
      end
    for (int unsigned lane = 0; lane < MaxLanes; lane++)
      for (int unsigned share = 0; share < 2; share++) begin
        words.push_back(kg_ram_word_t'(dut.u_mul.u_prep.u_gate_chk.share_q[lane][share]));
        store.push_back(StallStores - 1);
      end
    words.push_back(kg_ram_word_t'(dut.u_mul.u_prep.u_gate_chk.result_q));
    store.push_back(StallStores - 1);
  endfunction

  // hold the source once the word on offer is taken
  task automatic stall_at_word(input int unsigned target, input string what);
    longint unsigned start;
    start = cycle;
    while (u_entropy.cfg.taken.size() < target) begin
      @(posedge clk);
      if (cycle - start > 400000) begin
        fail($sformatf("%s: entropy word %0d never taken", what, target));
        return;
      end
    end
  endtask

  // Stop the source for the given cycles and check that the step in progress holds: the same unit
  // enables, no PRNG step, no multiplier advance, no bus request and every RAM word unchanged. The
  // check starts StallSettle cycles after the last word, because words taken before it may still
  // reach a RAM.
  task automatic stall_hold(input int unsigned phase, input int unsigned length,
                            input int unsigned pct, input string what);
    kg_ram_word_t settled[$];
    kg_ram_word_t released[$];
    int unsigned store[$];
    int unsigned changed[StallStores];
    dpk_unit_vec_t enables;
    int unsigned ready_cycles;
    int unsigned moved;
    int unsigned steps;
    int unsigned advances;
    int unsigned requests;
    int unsigned words;
    int unsigned window;
    bit phase_ok;
    string where;
    where = $sformatf("%s, stall in the %s", what, stall_phase_name(phase));
    u_entropy.cfg.valid_pct = 0;
    @(posedge clk);
    while (entropy_valid === 1'b1) @(posedge clk);
    wait_cycles(StallSettle);

    enables = dut.seq_all_unit_en;
    case (phase)
      StallPhaseReseed: phase_ok = enables === StallReseedUnits && reseed_words < PrngSeedWords;
      StallPhaseDraw: phase_ok = enables === StallDrawUnits && reseed_words >= PrngSeedWords;
      default: phase_ok = enables[UnitMul] === 1'b1 && reseed_words_open
          && reseed_sweep_reseeds != 0 && reseed_words < PrngSeedWords;
    endcase
    if (!phase_ok)
      fail($sformatf("%s: stall met unit enables 0x%03h with %0d words of the run taken", where,
                     enables, reseed_words));

    stall_snapshot(settled, store);
    window = length > StallSettle ? length - StallSettle : 1;
    ready_cycles = 0;
    moved = 0;
    steps = 0;
    advances = 0;
    requests = 0;
    words = 0;
    repeat (window) begin
      @(posedge clk);
      if (entropy_ready === 1'b1) ready_cycles++;
      if (dut.seq_all_unit_en !== enables) moved++;
      if (dut.u_prng.step_draw === 1'b1) steps++;
      if (dut.u_mul.u_p4_chk.ctrl_advance === 1'b1) advances++;
      if ((m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1)
          || (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1))
        requests++;
      if (entropy_valid === 1'b1 && entropy_ready === 1'b1) words++;
    end
    stall_snapshot(released, store);
    foreach (changed[i]) changed[i] = 0;
    foreach (settled[i]) if (released[i] !== settled[i]) changed[store[i]]++;
    u_entropy.cfg.valid_pct = pct;

    $display("%s: %0d cycles checked at cycle %0d, entropy wanted in %0d, unit enables 0x%03h",
             where, window, cycle, ready_cycles, enables);
    if (words != 0) fail($sformatf("%s: %0d entropy words taken from a stopped source", where,
                                   words));
    if (ready_cycles != window)
      fail($sformatf("%s: entropy wanted in only %0d of %0d cycles", where, ready_cycles, window));
    if (moved != 0)
      fail($sformatf("%s: unit enables changed in %0d cycles", where, moved));
    if (steps != 0 || advances != 0)
      fail($sformatf("%s: %0d PRNG steps and %0d multiplier advances", where, steps, advances));
    if (requests != 0) fail($sformatf("%s: %0d bus requests", where, requests));
    foreach (changed[i])
      if (changed[i] != 0)
        fail($sformatf("%s: %0d words of the %s changed", where, changed[i], stall_store_name(i)));
  endtask

  // Three key generations at HQC-1 on 1, 2 and 4 lanes, with entropy valid dropped at random and
  // held low once in the first reseed, once in the draws and once in a reseed inside the sweep.
  // RESEED_LIMIT is set low enough for the sweep to reseed.
  task automatic test_entropy_stall();
    int unsigned lanes[$] = '{0, 1, 2};
    dpk_tb_param_t p;
    mul_setup(600000);
    p = mul_param["kg_param_hqc1"];
    u_mem.cfg.backpressure($urandom_range(95, 70));
    reseed_watch = 1'b1;
    lanes.shuffle();
    foreach (lanes[i]) begin
      mul_job_t job;
      int unsigned limit;
      int unsigned pct;
      int unsigned first;
      bit hiding;
      string what;
      limit = $urandom_range(2048, 256);
      pct = $urandom_range(85, 25);
      hiding = $urandom_range(1);
      what = $sformatf("keygen %0d at %0d lanes, hiding %0d, limit %0d, source %0d%%", i,
                       1 << lanes[i], hiding, limit, pct);
      reg_write(RegReseedLimit, limit);
      reseed_arm(limit, mul_bound(p.n, p.omega, 1 << lanes[i], hiding));
      u_entropy.cfg.valid_pct = pct;
      first = reseed_runs.size();
      mul_post("kg_param_hqc1", mul_block["kg_param_hqc1"], lanes[i], hiding, {$urandom, $urandom},
               job);

      stall_at_word(job.entropy_mark + $urandom_range(PrngSeedWords - 4, 1), what);
      stall_hold(StallPhaseReseed, $urandom_range(1500, 300), pct, what);
      stall_at_word(job.entropy_mark + PrngSeedWords + $urandom_range(15, 1), what);
      stall_hold(StallPhaseDraw, $urandom_range(1500, 300), pct, what);
      stall_in_sweep_reseed($urandom_range(PrngSeedWords - 4, 1), first, what);
      stall_hold(StallPhaseSweep, $urandom_range(1500, 300), pct, what);

      mul_finish(job, StOk);
      mul_print(job);
      if (job.status == StOk) mul_check_run(job);
      if (reseed_runs.size() != first + 1) fail($sformatf("%s: %0d sweeps", what,
                                                          reseed_runs.size() - first));
      else reseed_print(what, reseed_runs[first]);
    end
    reg_write(RegReseedLimit, ResetReseedLimit);
    reseed_watch = 1'b0;
    if (reseed_errors != 0) fail($sformatf("%0d reseed errors", reseed_errors));
  endtask

  // the given word of a reseed that opened at a chunk boundary of the sweep
  task automatic stall_in_sweep_reseed(input int unsigned word, input int unsigned first,
                                       input string what);
    longint unsigned start;
    start = cycle;
    while (!(reseed_sweep && reseed_sweep_reseeds != 0 && reseed_words_open
             && reseed_words >= word)) begin
      @(posedge clk);
      if (reseed_runs.size() > first || cycle - start > 400000) begin
        fail($sformatf("%s: no reseed inside the sweep to stall", what));
        return;
      end
    end
  endtask

  // stops of the source inside reseeds of the job's sweeps, or through the sweep at limit 0, until
  // the run count reaches last
  task automatic reseed_stalls(input int unsigned stalls, input int unsigned pct,
                               input int unsigned last);
    if (reseed_limit_job == 0) begin
      while (!reseed_sweep && reseed_runs.size() < last) @(posedge clk);
      u_entropy.cfg.valid_pct = 0;
      while (reseed_sweep) @(posedge clk);
      u_entropy.cfg.valid_pct = pct;
      return;
    end
    for (int unsigned s = 0; s < stalls; s++) begin
      int unsigned seen;
      int unsigned word;
      seen = reseed_opened;
      word = $urandom_range(PrngSeedWords - 2, 1);
      while (!(reseed_sweep && reseed_opened > seen && reseed_words_open
               && reseed_words >= word)) begin
        @(posedge clk);
        if (reseed_runs.size() >= last) return;
      end
      u_entropy.cfg.valid_pct = 0;
      wait_cycles($urandom_range(1500, 300));
      u_entropy.cfg.valid_pct = pct;
    end
  endtask

  typedef struct {
    int unsigned limit;
    int unsigned lanes_log2;
    bit hiding;
    int unsigned rewrite;
  } reseed_case_t;

  // Key generations at HQC-1 with RESEED_LIMIT at 5, 16, a few chunks' worth of steps and 0, then
  // two encapsulations on the last keys. The source is valid part of the time and stops for a while
  // inside reseeds of each sweep, or through the whole sweep at limit 0. Every job agrees with the
  // model and the bound P4 checker stays quiet.
  task automatic test_reseed_stall();
    reseed_case_t cases[$];
    reseed_case_t encaps[$];
    int unsigned chunk;
    int unsigned due_mid;
    int unsigned chunk_reseeds;
    int unsigned zero_sweeps;
    mul_job_t keys;
    dpk_tb_param_t p;
    mul_setup(1200000);
    p = mul_param["kg_param_hqc1"];
    u_mem.cfg.backpressure($urandom_range(95, 70));
    reseed_watch = 1'b1;
    chunk = words_of(p.n) + 12;
    cases.push_back(reseed_case_t'{5, 0, 1'($urandom_range(1)), 16});
    cases.push_back(reseed_case_t'{16, 2, 1'b1, 0});
    cases.push_back(reseed_case_t'{$urandom_range(3 * chunk, chunk), 0, 1'b0, 5});
    cases.push_back(reseed_case_t'{$urandom_range(3000, 1000), 1, 1'b1, 0});
    cases.push_back(reseed_case_t'{0, $urandom_range(2), 1'b0, 16});
    due_mid = 0;
    chunk_reseeds = 0;
    zero_sweeps = 0;

    foreach (cases[i]) begin
      mul_job_t job;
      int unsigned pct;
      int unsigned first;
      int unsigned agreed;
      string what;
      pct = $urandom_range(60, 30);
      what = $sformatf("keygen at %0d lanes, hiding %0d, limit %0d, source %0d%%",
                       1 << cases[i].lanes_log2, cases[i].hiding, cases[i].limit, pct);
      reg_write(RegReseedLimit, cases[i].limit);
      reseed_arm(cases[i].limit, mul_bound(p.n, p.omega, 1 << cases[i].lanes_log2,
                                           cases[i].hiding));
      u_entropy.cfg.valid_pct = pct;
      first = reseed_runs.size();
      agreed = sb_jobs_agreed;
      mul_post("kg_param_hqc1", mul_block["kg_param_hqc1"], cases[i].lanes_log2, cases[i].hiding,
               {$urandom, $urandom}, job);

      // the job keeps the limit it was admitted with
      if (cases[i].rewrite != 0) begin
        stall_at_word(job.entropy_mark + 1, what);
        reg_write(RegReseedLimit, cases[i].rewrite);
      end
      reseed_stalls(2, pct, first + 1);
      mul_finish(job, StOk);
      mul_print(job);
      if (job.status == StOk) mul_check_run(job);
      if (sb_jobs_agreed != agreed + 1) fail($sformatf("%s: outputs not found equal to the model's",
                                                       what));
      reseed_check_job(job, first, what, due_mid, chunk_reseeds, zero_sweeps);
      keys = job;
    end

    // Encapsulations on the last keys, whose two products are apart by steps that also draw. At
    // limit 16 the last chunk of the first product always passes the limit, so the h step after it
    // must open with a reseed.
    encaps.push_back(reseed_case_t'{16, 2, 1'b1, 0});
    encaps.push_back(reseed_case_t'{$urandom_range(3 * chunk, chunk), 1, 1'b0, 0});
    foreach (encaps[i]) begin
      mul_job_t job;
      int unsigned pct;
      int unsigned first;
      int unsigned agreed;
      string what;
      pct = $urandom_range(60, 30);
      what = $sformatf("encaps at %0d lanes, hiding %0d, limit %0d, source %0d%%",
                       1 << encaps[i].lanes_log2, encaps[i].hiding, encaps[i].limit, pct);
      reg_write(RegReseedLimit, encaps[i].limit);
      reseed_arm(encaps[i].limit, mul_bound(p.n, p.omega_r, 1 << encaps[i].lanes_log2,
                                            encaps[i].hiding));
      u_entropy.cfg.valid_pct = pct;
      first = reseed_runs.size();
      agreed = sb_jobs_agreed;
      mul_encaps_post(keys, encaps[i].lanes_log2, encaps[i].hiding, {$urandom, $urandom}, job);
      reseed_stalls(3, pct, first + 2);
      mul_finish(job, StOk);
      mul_print(job);
      if (job.status == StOk) for (int unsigned r = 0; r < job.runs; r++) mul_check_run(job, r);
      if (sb_jobs_agreed != agreed + 1) fail($sformatf("%s: outputs not found equal to the model's",
                                                       what));
      reseed_check_job(job, first, what, due_mid, chunk_reseeds, zero_sweeps);
    end

    $display("reseeds over the test: %0d opened at chunk boundaries, %0d due in mid-chunk, %0d %s",
             chunk_reseeds, due_mid, zero_sweeps, "sweeps at limit 0 with the source stopped");
    if (chunk_reseeds == 0 || due_mid == 0 || zero_sweeps == 0)
      fail("a reseed case of the test never occurred");
    if (reseed_errors != 0) fail($sformatf("%0d reseed errors", reseed_errors));
    reg_write(RegReseedLimit, ResetReseedLimit);
    reseed_watch = 1'b0;
  endtask

  // each sweep of a finished job against its limit
  task automatic reseed_check_job(input mul_job_t job, input int unsigned first, input string what,
                                  inout int unsigned due_mid, inout int unsigned chunk_reseeds,
                                  inout int unsigned zero_sweeps);
    int unsigned words;
    int unsigned expected_words;
    if (reseed_runs.size() - first != mul_sweeps(job.opcode)) begin
      fail($sformatf("%s: %0d sweeps, expected %0d", what, reseed_runs.size() - first,
                     mul_sweeps(job.opcode)));
      return;
    end
    for (int unsigned r = first; r < reseed_runs.size(); r++) begin
      reseed_run_t run;
      string name;
      run = reseed_runs[r];
      name = $sformatf("%s, sweep %0d", what, r - first);
      reseed_print(name, run);
      due_mid += run.due_mid;
      chunk_reseeds += run.reseeds;
      if (!run.done) fail($sformatf("%s: ended without done", name));
      if (reseed_limit_job == 0) begin
        if (run.ready_cycles != 0 || run.reseeds != 0)
          fail($sformatf("%s: entropy wanted in %0d cycles at RESEED_LIMIT 0", name,
                         run.ready_cycles));
        if (run.done) zero_sweeps++;
        continue;
      end
      if (run.reseeds == 0) fail($sformatf("%s: no reseed inside the sweep", name));
      else if (run.advances_after == 0 || run.stall_cycles == 0)
        fail($sformatf("%s: %0d advances after the first reseed, %0d cycles waiting for entropy",
                       name, run.advances_after, run.stall_cycles));
      for (int unsigned lane = 0; lane < MaxLanes; lane++)
        if ((lane < job.lanes) != (run.taps[lane] != 0))
          fail($sformatf("%s: lane %0d met the P4 checker %0d times", name, lane,
                         run.taps[lane]));
    end

    // a key generation at limit 0 takes the first reseed and its draws alone
    if (reseed_limit_job == 0) begin
      words = u_entropy.cfg.taken.size() - job.entropy_mark;
      expected_words = PrngSeedWords + 2 * ((job.block[13][53:48] + 7) / 8) + 1
          + 2 * ((sigma_length(job.block) + 7) / 8) + 1;
      if (job.opcode != OpKeygen || words != expected_words)
        fail($sformatf("%s: %0d entropy words at RESEED_LIMIT 0, expected %0d", what, words,
                       expected_words));
    end
  endtask

  // completion records and descriptor fetches by context
  bit queue_watch = 1'b0;
  int unsigned queue_rung[NumCtx];
  int unsigned queue_records[NumCtx];
  int unsigned queue_fetches[NumCtx];
  longint unsigned queue_record_addr[NumCtx][$];
  bit queue_busy_seen = 1'b0;
  logic queue_all_busy = 1'b0;
  logic queue_desc_wrap = 1'b0;
  logic queue_cpl_wrap = 1'b0;

  function automatic int queue_cpl_owner(longint unsigned addr);
    for (int unsigned c = 0; c < NumCtx; c++)
      if (fw_cpl_size[c] != 0 && addr >= fw_cpl_base[c]
          && addr < fw_cpl_base[c] + 16 * fw_cpl_size[c])
        return c;
    return -1;
  endfunction

  always @(posedge clk) begin
    queue_desc_wrap = 1'b0;
    queue_cpl_wrap = 1'b0;
    if (queue_watch && rst_n) begin
      bit busy;
      if (m_axi_awvalid && m_axi_awready) begin
        int owner;
        owner = queue_cpl_owner(m_axi_awaddr);
        if (owner >= 0) begin
          queue_cpl_wrap = queue_records[owner] != 0 && m_axi_awaddr == fw_cpl_base[owner];
          queue_record_addr[owner].push_back(m_axi_awaddr);
          queue_records[owner]++;
        end
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 0 && m_axi_arlen == 15) begin
        int owner;
        owner = ring_owner(m_axi_araddr);
        if (owner >= 0) begin
          queue_desc_wrap = queue_fetches[owner] != 0 && m_axi_araddr == fw_desc_base[owner];
          queue_fetches[owner]++;
        end
      end
      busy = 1'b1;
      for (int unsigned c = 0; c < NumCtx; c++) if (queue_rung[c] <= queue_records[c]) busy = 1'b0;
      queue_all_busy = busy;
      if (busy) queue_busy_seen = 1'b1;
    end else begin
      queue_all_busy = 1'b0;
    end
  end

  // a key generation on the context's job slot, the doorbell left to the caller
  task automatic queue_post(input int unsigned ctx, input int unsigned slot);
    ctx_job_t job;
    dpk_tb_desc_t d;
    d = slot_desc(ctx, OpKeygen, slot, 0, 0, desc_flags($urandom_range(2), 1'b0, 1'b0, 1'b0),
                  32'h5100_0000 | (ctx << 8) | slot);
    job.ctx = ctx;
    job.opcode = OpKeygen;
    job.flags = d.flags;
    job.tag = d.tag;
    job.status = StOk;
    job.desc = desc_block(d);
    job.param = param_block(param_small);
    job.done = 1'b0;
    post(ctx, job.desc, job.desc_index, 1'b0);
    corder[ctx].push_back(cjobs.size());
    cjobs.push_back(job);
  endtask

  // Key generations queued on all sixteen contexts at once, on descriptor rings one entry deeper
  // than the first wave and short completion rings. Firmware posts the rest of each context's jobs
  // as records come back, so both rings wrap.
  task automatic test_keygen_contexts();
    int unsigned total[NumCtx];
    int unsigned posted[NumCtx];
    int unsigned taken[NumCtx];
    int unsigned cpl_first[NumCtx];
    int unsigned order[$];
    int unsigned jobs;
    int unsigned done_count;
    int unsigned agreed_mark;
    longint unsigned start;
    cycle_budget = QueueJobBudget + 200000;
    load_cases();
    fair_reset();
    admission_watch = 1'b1;
    foreach (queue_rung[c]) begin
      queue_rung[c] = 0;
      queue_records[c] = 0;
      queue_fetches[c] = 0;
      queue_record_addr[c].delete();
    end
    queue_busy_seen = 1'b0;
    queue_watch = 1'b1;
    u_mem.cfg.backpressure($urandom_range(95, 70));
    u_entropy.cfg.valid_pct = $urandom_range(100, 60);

    jobs = 0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      int unsigned queued;
      queued = $urandom_range(3, 2);
      total[c] = queued + $urandom_range(3, 1);
      jobs += total[c];
      put_param(c, 0, param_small);
      ctx_open(c, queued + 1, $urandom_range(4, 3));
      cpl_first[c] = fw_cpl_head[c];
      for (int unsigned k = 0; k < queued; k++) queue_post(c, k);
      posted[c] = queued;
      taken[c] = 0;
      order.push_back(c);
    end
    order.shuffle();
    foreach (order[i]) begin
      fair_doorbell(order[i], posted[order[i]]);
      queue_rung[order[i]] += posted[order[i]];
    end

    // records back in the firmware, each freed descriptor slot filled again
    done_count = 0;
    start = cycle;
    while (done_count < jobs) begin
      if (cycle - start > QueueJobBudget) begin
        fail($sformatf("%0d of %0d records after %0d cycles", done_count, jobs, cycle - start));
        break;
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        int unsigned count;
        take_records(c, taken[c], count);
        done_count += count;
        while (posted[c] < total[c] && posted[c] - taken[c] < fw_desc_size[c] - 1) begin
          queue_post(c, posted[c]);
          posted[c]++;
          fair_doorbell(c, 1);
          queue_rung[c]++;
        end
      end
      wait_cycles(50);
    end
    $display("contexts: %0d key generations in %0d cycles, longest wait %0d admissions of others",
             jobs, cycle - start, fair_worst);
    if (!queue_busy_seen) fail("the sixteen contexts never had jobs queued at once");

    // round robin from the first admission while every context still has a descriptor queued
    if (admissions.size() < NumCtx + 1)
      fail($sformatf("%0d descriptor fetches", admissions.size()));
    else
      for (int unsigned i = 1; i <= NumCtx; i++)
        if (admissions[i].ctx != (admissions[i-1].ctx + 1) % NumCtx)
          fail($sformatf("admission %0d went to context %0d after context %0d", i,
                         admissions[i].ctx, admissions[i-1].ctx));

    // descriptor fetches, records and results of each context in ring order
    agreed_mark = sb_jobs_agreed;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (queue_record_addr[c].size() != corder[c].size())
        fail($sformatf("context %0d wrote %0d records for %0d jobs", c,
                       queue_record_addr[c].size(), corder[c].size()));
      for (int unsigned k = 0; k < corder[c].size(); k++) begin
        ctx_job_t job;
        sb_job_t check;
        longint unsigned slot_addr;
        int index;
        string what;
        job = cjobs[corder[c][k]];
        what = $sformatf("context %0d job %0d (descriptor slot %0d)", c, k, job.desc_index);
        if (!job.done) begin
          fail($sformatf("%s: no record", what));
          continue;
        end
        index = find_admission(c, k);
        check = ctx_check_job(job, index, what);
        sb_check(check, job.cpl);
        if (index < 0) begin
          fail($sformatf("%s: no descriptor fetch seen", what));
          continue;
        end
        if (admissions[index].desc_index != job.desc_index)
          fail($sformatf("%s: fetch %0d of the context read slot %0d", what, k,
                         admissions[index].desc_index));
        slot_addr = fw_cpl_base[c] + 16 * ((cpl_first[c] + k) % fw_cpl_size[c]);
        if (k < queue_record_addr[c].size() && queue_record_addr[c][k] != slot_addr)
          fail($sformatf("%s: record written to 0x%08h, expected 0x%08h", what,
                         queue_record_addr[c][k], slot_addr));
        check_isolation(index, what);
        check_job_key(job, index, what);
      end
      reg_expect(ctx_reg(c, CtxDescHead), fw_desc_tail[c], '1,
                 $sformatf("context %0d DESC_HEAD", c));
      reg_expect(ctx_reg(c, CtxCplTail), fw_cpl_head[c], '1, $sformatf("context %0d CPL_TAIL", c));
      reg_expect(ctx_reg(c, CtxStatus), 32'(StOk) << 8, 32'h0000_FF0F,
                 $sformatf("context %0d STATUS", c));
    end
`ifdef DPK_MODEL
    if (sb_jobs_agreed - agreed_mark != jobs)
      fail($sformatf("%0d of %0d key generations agree with the model",
                     sb_jobs_agreed - agreed_mark, jobs));
`else
    fail("the context test compares every job with the reference model, which this build lacks");
`endif
    queue_watch = 1'b0;
    admission_watch = 1'b0;
  endtask
`endif
