  // multiplier events of the watched job, by cycle
  bit mul_offsets_watch = 1'b0;
  longint unsigned mul_offsets_starts[$];
  longint unsigned mul_offsets_requests[$];
  longint unsigned mul_offsets_results[$];
  longint unsigned mul_offsets_clears[$];
  int unsigned mul_offsets_gate_cycles = 0;

  always @(posedge clk) begin
    if (mul_offsets_watch && rst_n && dut.u_mul.seq_mul_en_i) begin
      if (dut.u_mul.seq_mul_start_i) mul_offsets_starts.push_back(cycle);
      if (dut.u_mul.mul_conv_submodn_o.valid) mul_offsets_requests.push_back(cycle);
      if (dut.u_mul.conv_mul_submodn_i.valid) mul_offsets_results.push_back(cycle);
      if (dut.u_mul.seq_mul_clear_i) mul_offsets_clears.push_back(cycle);
      if (dut.u_mul.u_prep.u_gate_chk.gate_open != '0) mul_offsets_gate_cycles++;
    end
  end

  task automatic mul_offsets_arm();
    mul_offsets_starts.delete();
    mul_offsets_requests.delete();
    mul_offsets_results.delete();
    mul_offsets_clears.delete();
    mul_offsets_watch = 1'b1;
  endtask

  // the chunk's conversions in the reference job
  typedef struct {
    longint unsigned start;
    longint unsigned first;
    longint unsigned last;
  } mul_window_t;

  // Two conversions per entry, chunks of one entry per lane, conversions and results in order. The
  // window runs from the chunk's first request to two cycles after its last result.
  function automatic bit mul_offsets_window(input int unsigned omega, input int unsigned lanes,
                                            input int unsigned chunk, output mul_window_t window);
    int unsigned preceding;
    int unsigned count;
    preceding = 2 * lanes * chunk;
    count = 2 * (omega - lanes * chunk < lanes ? omega - lanes * chunk : lanes);
    window = '{0, 0, 0};
    if (mul_offsets_starts.size() != 1) begin
      fail($sformatf("reference job: %0d multiplier starts, expected 1",
                     mul_offsets_starts.size()));
      return 1'b0;
    end
    if (mul_offsets_requests.size() != 2 * omega || mul_offsets_results.size() != 2 * omega) begin
      fail($sformatf("reference job: %0d conversion requests and %0d results, expected %0d each",
                     mul_offsets_requests.size(), mul_offsets_results.size(), 2 * omega));
      return 1'b0;
    end
    window.start = mul_offsets_starts[0];
    window.first = mul_offsets_requests[preceding];
    window.last = mul_offsets_results[preceding+count-1] + 2;
    return 1'b1;
  endfunction

  // The clear is placed by the multiplier's own start, because the lead from the descriptor fetch
  // changes after an alarm. Where the chunk's first request was seen, it must lie where it lay in
  // the reference job, or the offsets measured are not those of the reference.
  function automatic longint signed mul_offsets_landed(input mul_window_t window,
                                                       input int unsigned preceding,
                                                       input longint unsigned fire,
                                                       output bit found);
    longint unsigned clear;
    found = 1'b0;
    clear = 0;
    foreach (mul_offsets_clears[i]) begin
      if (mul_offsets_clears[i] >= fire) begin
        clear = mul_offsets_clears[i];
        break;
      end
    end
    if (clear == 0 || mul_offsets_starts.size() == 0) return 0;
    found = 1'b1;
    if (mul_offsets_requests.size() > preceding && mul_offsets_requests[preceding] < clear
        && mul_offsets_requests[preceding] - mul_offsets_starts[0] != window.first - window.start)
      fail($sformatf("chunk's first request %0d cycles after the start, %0d in the reference",
                     mul_offsets_requests[preceding] - mul_offsets_starts[0],
                     window.first - window.start));
    return longint'(clear - mul_offsets_starts[0]) - longint'(window.first - window.start);
  endfunction

  // One abort or alarm per job, aimed so that the multiplier's clear lands at each offset of the
  // window in turn. The aim follows the offset last measured, and an offset missed is tried again
  // a few times before the sweep gives up on it.
  task automatic mul_offsets_sweep(input int unsigned ctx, inout int unsigned tag,
                                   input bit alarm_cause, input int unsigned flags,
                                   input mul_window_t window, input int unsigned preceding,
                                   input longint unsigned lead, output int unsigned hits[longint]);
    longint signed shift;
    longint signed span;
    int unsigned jobs;
    string name;
    name = alarm_cause ? "alarm" : "abort";
    span = longint'(window.last - window.first);
    hits.delete();
    jobs = 0;
    shift = alarm_cause ? 8 : 16;
    for (longint signed target = 0; target <= span; target++) begin
      if (hits.exists(target)) continue;
      for (int unsigned attempt = 0; attempt < 4; attempt++) begin
        longint signed aim;
        longint signed offset;
        longint signed landed;
        longint unsigned before_fire;
        string state;
        bit found;
        aim = longint'(lead) + target - shift;
        if (aim < 0) begin
          fail($sformatf("%s offset %0d needs the cause before the descriptor fetch", name,
                         target));
          break;
        end
        tag++;
        jobs++;
        mul_offsets_arm();
        before_fire = cycle;
        offsets_run(ctx, tag, alarm_cause, aim, offset, state, flags);
        mul_offsets_watch = 1'b0;
        landed = mul_offsets_landed(window, preceding, before_fire, found);
        if (!found) begin
          fail($sformatf("%s aimed at offset %0d: no multiplier clear after the cause", name,
                         target));
          break;
        end
        $display("mul offsets: %s aimed at offset %0d, clear at offset %0d (%s)", name, target,
                 landed, state);
        if (!hits.exists(landed)) hits[landed] = 0;
        hits[landed]++;
        if (landed == target) break;
        shift += landed - target;
      end
    end
    foreach (hits[offset])
      if (offset < 0 || offset > span)
        $display("mul offsets: %0d %s clears outside the window, at offset %0d", hits[offset],
                 name, offset);
    for (longint signed row = 0; row <= span; row += 20) begin
      string counts;
      counts = "";
      for (longint signed offset = row; offset < row + 20 && offset <= span; offset++)
        counts = {counts, $sformatf(" %0d", hits.exists(offset) ? hits[offset] : 0)};
      $display("mul offsets: %s clears at offsets %0d and on:%s", name, row, counts);
    end
    for (longint signed offset = 0; offset <= span; offset++)
      if (!hits.exists(offset))
        fail($sformatf("no %s clear landed at offset %0d of %0d", name, offset, span));
    $display("mul offsets: %0d %ss for %0d offsets", jobs, name, span + 1);
  endtask

  task automatic mul_offsets_reference(input int unsigned ctx, inout int unsigned tag,
                                       input int unsigned flags, input string what,
                                       output longint unsigned fetch);
    tag++;
    mul_offsets_arm();
    offsets_post(ctx, tag, StOk, fetch, flags);
    finish_job(cjobs.size() - 1, what);
    offsets_watch = 1'b0;
    mul_offsets_watch = 1'b0;
  endtask

  // Aborts, then alarms, whose multiplier clear lands at every cycle from the first conversion
  // request of chunk 1 of a four-lane product to two cycles after its last result. The small set
  // runs without hiding. Hiding needs m >= 16, so the hiding run takes the k = 8 set (m = 21), also
  // of weight 10. Every job draws the entropy of the reference job, and a checked job follows each
  // sweep.
  task automatic test_mul_abort_offsets();
    localparam int unsigned Lanes = 4;
    localparam int unsigned Chunk = 1;
    int unsigned ctx;
    int unsigned tag;
    int unsigned flags;
    int unsigned hits[longint];
    int unsigned preceding;
    longint unsigned fetch;
    longint unsigned lead;
    mul_window_t window;
    dpk_tb_param_t sets[2];
    dpk_tb_block_t block;
    cycle_budget = 4000000;
    load_cases();
    sets[0] = param_small;
    load_param("top_param_k8.hex", sets[1], block);
    fair_reset();
    admission_watch = 1'b1;
    ctx = 3;
    tag = 32'hA500_0000;
    u_mem.cfg.zero_wait();
    u_entropy.cfg.valid_pct = 100;
    ctx_open(ctx, 16, 16);
    preceding = 2 * Lanes * Chunk;

    for (int hiding = 0; hiding < 2; hiding++) begin
      if (sets[hiding].omega <= Lanes * (Chunk + 1))
        fail($sformatf("omega %0d leaves chunk %0d the last", sets[hiding].omega, Chunk));
      put_param(ctx, 0, sets[hiding]);
      offsets_block = param_block(sets[hiding]);
      offsets_block_own = 1'b1;
      flags = desc_flags($clog2(Lanes), hiding[0], 1'b0, 1'b0);
      mul_offsets_reference(ctx, tag, flags, "reference job", fetch);
      if (!mul_offsets_window(sets[hiding].omega, Lanes, Chunk, window)) break;
      lead = window.first - fetch;
      $display("mul offsets: n %0d, hiding %0d, chunk %0d from %0d to %0d cycles after the start",
               sets[hiding].n, hiding, Chunk, window.first - window.start,
               window.last - window.start);

      mul_offsets_sweep(ctx, tag, 1'b0, flags, window, preceding, lead, hits);
      mul_offsets_reference(ctx, tag, flags, "job after the aborts", fetch);
      mul_offsets_sweep(ctx, tag, 1'b1, flags, window, preceding, lead, hits);
      mul_offsets_reference(ctx, tag, flags, "job after the alarms", fetch);
    end
    if (mul_offsets_gate_cycles == 0) fail("the gate checker saw no share gate open");
    $display("mul offsets: share gates open in %0d enabled cycles", mul_offsets_gate_cycles);
    offsets_block_own = 1'b0;
    admission_watch = 1'b0;
  endtask
