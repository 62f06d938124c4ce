  // sequencer trace of the watched job, by cycle from its first StSeed cycle
  bit offsets_watch = 1'b0;
  int unsigned offsets_ctx = 0;
  longint unsigned offsets_seed = 0;
  longint unsigned offsets_request = 0;
  longint unsigned offsets_arrival = 0;
  longint unsigned offsets_done = 0;
  longint unsigned offsets_record = 0;
  string offsets_landed = "";
  string offsets_trace[$];

  always @(posedge clk) begin
    if (offsets_watch && rst_n) begin
      if (offsets_seed == 0 && dut.u_seq.state_q.name() == "StSeed") offsets_seed = cycle;
      if (offsets_seed != 0) offsets_trace.push_back(dut.u_seq.state_q.name());
      if (offsets_request == 0 && dut.u_host.regs_job_abort[offsets_ctx]) offsets_request = cycle;
      if (offsets_arrival == 0 && (dut.u_seq.host_seq_abort_i || dut.u_seq.alarm_i)) begin
        offsets_arrival = cycle;
        offsets_landed = dut.u_seq.state_q.name();
      end
      if (offsets_done == 0 && dut.u_seq.seq_host_done_o) offsets_done = cycle;
      if (offsets_record == 0 && m_axi_awvalid && m_axi_awready && m_axi_awid == 0
          && m_axi_awaddr >= fw_cpl_base[offsets_ctx]
          && m_axi_awaddr < fw_cpl_base[offsets_ctx] + 16 * fw_cpl_size[offsets_ctx])
        offsets_record = cycle;
    end
  end

  task automatic offsets_arm(input int unsigned ctx);
    offsets_ctx = ctx;
    offsets_seed = 0;
    offsets_request = 0;
    offsets_arrival = 0;
    offsets_done = 0;
    offsets_record = 0;
    offsets_landed = "";
    offsets_trace.delete();
    offsets_watch = 1'b1;
  endtask

  // parameter block that the scoreboard takes for the posted jobs, where not the small set
  bit offsets_block_own = 1'b0;
  dpk_tb_block_t offsets_block;

  // post a job and return the cycle of its descriptor fetch
  task automatic offsets_post(input int unsigned ctx, input int unsigned tag,
                              input int unsigned status, output longint unsigned fetch,
                              input int unsigned flags = 0);
    int unsigned seen;
    seen = admissions.size();
    offsets_arm(ctx);
    // every job draws the same entropy words, so its secrets, and with them the sampler's steps
    // and the early reseed, are those of the reference job
    u_entropy.cfg.restart = 1'b1;
    post_slot_job(ctx, OpKeygen, 0, 0, 0, flags, tag, status);
    if (offsets_block_own) cjobs[cjobs.size()-1].param = offsets_block;
    while (admissions.size() == seen) @(posedge clk);
    fetch = admissions[admissions.size()-1].cycle;
  endtask

  function automatic bit offsets_short(input string name);
    return name == "StSeed" || name == "StIssue" || name == "StLoad" || name == "StEarly";
  endfunction

  // the first cycle of each one-cycle state, and the cycle before the last of the closing sweep
  function automatic void offsets_firsts(input string trace[$], output int unsigned firsts[$]);
    bit seen[string];
    int last_sweep;
    firsts.delete();
    last_sweep = -1;
    foreach (trace[i]) begin
      if (offsets_short(trace[i]) && !seen.exists(trace[i])) begin
        firsts.push_back(i);
        seen[trace[i]] = 1'b1;
      end
      if (trace[i] == "StSweep") last_sweep = i;
    end
    if (last_sweep > 0) firsts.push_back(last_sweep - 1);
  endfunction

  // states in which an abort or an alarm reaches the sequencer and is counted
  function automatic bit offsets_reachable(input string name);
    return name != "StReport" && name != "StIdle";
  endfunction

  // One job whose abort or alarm is started a number of cycles after its descriptor fetch. The
  // offset is counted from the job's first StSeed cycle to the cycle the cause reaches the
  // sequencer, or for an abort that comes too late, to the cycle it reaches the context.
  task automatic offsets_run(input int unsigned ctx, input int unsigned tag, input bit alarm_cause,
                             input longint unsigned delay, output longint signed offset,
                             output string landed, input int unsigned flags = 0);
    longint unsigned fetch;
    longint unsigned fire;
    longint unsigned alarm_low;
    int unsigned status;
    offsets_post(ctx, tag, alarm_cause ? StAlarm : StAbort, fetch, flags);
    fire = fetch + delay;
    while (cycle < fire) @(posedge clk);
    if (alarm_cause) begin
      @(negedge clk);
      alarm = 1'b1;
      while (offsets_arrival == 0) @(posedge clk);
      wait_cycles(20);
      alarm = 1'b0;
      alarm_low = cycle;
    end else begin
      reg_write(ctx_reg(ctx, CtxCtrl), 32'h3);
      while (offsets_request == 0) @(posedge clk);
      // the report fixes the status, so an abort from that cycle on leaves the record at OK
      if (offsets_done != 0 && offsets_request >= offsets_done) cjobs[cjobs.size()-1].status = StOk;
    end
    landed = offsets_arrival != 0 ? offsets_landed : "none";
    offset = longint'(offsets_arrival != 0 ? offsets_arrival : offsets_request)
        - longint'(offsets_seed);
    status = cjobs[cjobs.size()-1].status;
    finish_job(cjobs.size() - 1, $sformatf("%s at offset %0d in %s",
                                           alarm_cause ? "alarm" : "abort", offset, landed));
    offsets_watch = 1'b0;
    $display("abort offsets: %s %0d after the fetch, StSeed %0d after it, offset %0d in %s, %s",
             alarm_cause ? "alarm" : "abort", delay, offsets_seed - fetch, offset, landed,
             status_name(status));
    if (alarm_cause) begin
      // the record waits for the synchronized input to fall, and the alarm stays latched
      if (offsets_record <= alarm_low)
        fail($sformatf("alarm record written in cycle %0d, before alarm_i fell in cycle %0d",
                       offsets_record, alarm_low));
      reg_expect(RegStatus, 32'h1, 32'h3, "STATUS after the alarm");
      reg_write(RegAlarmClear, 32'h1);
      reg_poll(RegStatus, 32'hB, 32'h0, 100000, "alarm cleared and zeroization done");
      reg_expect(ctx_reg(ctx, CtxCplTail), fw_cpl_head[ctx], 32'hFFFF, "one record for the alarm");
    end else begin
      reg_expect(ctx_reg(ctx, CtxCtrl), 32'h0, 32'h3, "CTRL after the abort");
      reg_write(ctx_reg(ctx, CtxCtrl), 32'h1);
    end
  endtask

  // aim a cause at each offset of the reference job, and where a state not yet reached is missed,
  // at the offsets around it as well
  task automatic offsets_sweep(input int unsigned ctx, inout int unsigned tag,
                               input bit alarm_cause, input int unsigned targets[$],
                               input string trace[$],
                               input longint unsigned seed_delay, output int unsigned hits[string]);
    int signed around[7] = '{0, -1, 1, -2, 2, -3, 3};
    longint signed offset;
    longint signed shift;
    string landed;
    hits.delete();
    tag++;
    offsets_run(ctx, tag, alarm_cause, seed_delay + 8, offset, landed);
    shift = offset - 8;

    // the zeroization after an alarm leaves the block in another state than the end of a job, so
    // the alarms are aimed by a reference job that follows one
    if (alarm_cause) begin
      longint unsigned fetch;
      tag++;
      offsets_post(ctx, tag, StOk, fetch);
      finish_job(cjobs.size() - 1, "reference job after an alarm");
      offsets_watch = 1'b0;
      trace = offsets_trace;
      offsets_firsts(trace, targets);
    end

    foreach (targets[k]) begin
      foreach (around[j]) begin
        longint signed aim;
        if (j > 0 && (hits.exists(trace[targets[k]]) || !offsets_reachable(trace[targets[k]])))
          break;
        aim = longint'(seed_delay) + longint'(targets[k]) + around[j] - shift;
        if (aim < 0) begin
          if (j == 0) fail($sformatf("offset %0d comes before the cause can arrive", targets[k]));
          continue;
        end
        tag++;
        offsets_run(ctx, tag, alarm_cause, aim, offset, landed);
        if (!hits.exists(landed)) hits[landed] = 0;
        hits[landed]++;
      end
    end
    foreach (hits[name])
      $display("abort offsets: %0d %ss reached the sequencer in %s", hits[name],
               alarm_cause ? "alarm" : "abort", name);
  endtask

  // An abort, then an alarm, is swept over every one-cycle state of a short key generation and
  // over the end of its closing sweep. A job whose abort reaches its context before the cycle of
  // the sequencer's report completes with ABORT, a later one keeps OK, and every alarm gives
  // ALARM. A checked job follows each sweep.
  task automatic test_abort_offsets();
    int unsigned ctx;
    int unsigned tag;
    int unsigned targets[$];
    int unsigned alarm_targets[$];
    int unsigned hits[string];
    string trace[$];
    string wanted[$];
    longint unsigned fetch;
    longint unsigned seed_delay;
    int last_sweep;
    int report;
    cycle_budget = 1500000;
    load_cases();
    fair_reset();
    admission_watch = 1'b1;
    ctx = 5;
    tag = 32'hAF00_0000;
    u_mem.cfg.zero_wait();
    u_entropy.cfg.valid_pct = 100;
    // a low limit puts an early reseed before the multiplications
    reg_write(RegReseedLimit, 32'd16);
    put_param(ctx, 0, param_small);
    ctx_open(ctx, 16, 16);

    // reference run
    offsets_post(ctx, tag, StOk, fetch);
    finish_job(cjobs.size() - 1, "reference job");
    offsets_watch = 1'b0;
    seed_delay = offsets_seed - fetch;
    trace = offsets_trace;
    last_sweep = -1;
    report = -1;
    foreach (trace[i]) begin
      if (offsets_short(trace[i])) targets.push_back(i);
      if (trace[i] == "StSweep") last_sweep = i;
      if (report < 0 && trace[i] == "StReport") report = i;
    end
    offsets_firsts(trace, alarm_targets);
    if (alarm_targets.size() != 5) fail("the reference job has no early reseed");
    if (last_sweep < 2 || report < 0) begin
      fail("the reference job has no closing sweep and report");
      return;
    end
    for (int i = last_sweep - 2; i <= report + 1; i++) targets.push_back(i);
    $display("abort offsets: StSeed %0d cycles after the fetch, %0d-cycle job, %0d abort offsets",
             seed_delay, report + 1, targets.size());

    offsets_sweep(ctx, tag, 1'b0, targets, trace, seed_delay, hits);
    wanted = '{"StSeed", "StIssue", "StLoad", "StEarly", "StSweep", "StFlush"};
    foreach (wanted[i])
      if (!hits.exists(wanted[i]))
        fail($sformatf("no abort reached the sequencer in %s", wanted[i]));

    // the block recovers
    tag++;
    offsets_post(ctx, tag, StOk, fetch);
    finish_job(cjobs.size() - 1, "job after the aborts");
    offsets_watch = 1'b0;

    offsets_sweep(ctx, tag, 1'b1, alarm_targets, trace, seed_delay, hits);
    wanted = '{"StSeed", "StIssue", "StLoad", "StEarly", "StSweep"};
    foreach (wanted[i])
      if (!hits.exists(wanted[i]))
        fail($sformatf("no alarm reached the sequencer in %s", wanted[i]));

    tag++;
    offsets_post(ctx, tag, StOk, fetch);
    finish_job(cjobs.size() - 1, "job after the alarms");
    offsets_watch = 1'b0;
    admission_watch = 1'b0;
    reg_write(RegReseedLimit, ResetReseedLimit);
  endtask
