`ifndef DPK_NETLIST
  localparam string ClearSet = "top_param_n1200";
  localparam int unsigned ClearCtx = 3;
  localparam int unsigned ClearHigh = 20;
  localparam int unsigned ClearQuiet = 300;
  localparam int unsigned ClearBudget = 40000;
  localparam int unsigned ClearStartBudget = 5000;
  // cycles after the CTRL write handshake from which an aborted job makes no new request
  localparam int unsigned ClearStopLimit = 8;
  localparam int unsigned ClearDelays = 4;
  localparam int unsigned ClearOffsets[6] = '{0, 80, 160, 240, 320, 400};
  localparam int unsigned ClearCalibrationOffset = 200;
  localparam int unsigned ClearKemOffset = 200;
  // alarm rises from ClearWindowEarly cycles before the calibrated record write to
  // ClearWindowLate cycles after it
  localparam int ClearWindowEarly = 14;
  localparam int ClearWindowLate = 4;

  // one run of the plan
  typedef struct {
    int unsigned opcode;
    int unsigned offset;
    bit alarm;
    int unsigned delay;
    bit calibration;
    bit window;
    int early;
  } clear_spec_t;

  // what the ports showed of the stopped job
  typedef struct {
    longint unsigned start;
    longint unsigned abort;
    longint unsigned rise;
    longint unsigned fall;
    longint unsigned zero_first;
    longint unsigned zero_last;
    longint unsigned zero_end;
    int unsigned zero_episodes;
    longint unsigned read_gap;
    longint unsigned record;
    longint unsigned response;
    int unsigned writes;
    int unsigned status;
    int unsigned bus_mark;
    int unsigned wbeat_mark;
    int unsigned entropy_mark;
  } clear_run_t;

  bit clear_watch = 1'b0;
  bit clear_alarm_done = 1'b1;

  // register port handshakes
  int unsigned clear_writes = 0;
  longint unsigned clear_write_cycle = 0;
  longint unsigned clear_aw_cycle = 0;
  longint unsigned clear_w_cycle = 0;

  // descriptor fetch of the ring and the first entropy word after it
  bit clear_fetch_open = 1'b0;
  longint unsigned clear_fetch_last = 0;
  longint unsigned clear_start = 0;

  // record writes of the ring with their responses
  longint unsigned clear_record_aw[$];
  longint unsigned clear_record_addr[$];
  longint unsigned clear_record_b[$];
  bit clear_response_due[$];

  function automatic bit clear_is_record(input longint unsigned addr);
    return fw_cpl_size[ClearCtx] != 0 && addr >= fw_cpl_base[ClearCtx]
        && addr < fw_cpl_base[ClearCtx] + 16 * fw_cpl_size[ClearCtx];
  endfunction

  function automatic bit clear_is_desc(input longint unsigned addr);
    return fw_desc_size[ClearCtx] != 0 && addr >= fw_desc_base[ClearCtx]
        && addr < fw_desc_base[ClearCtx] + 128 * fw_desc_size[ClearCtx];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_response_due.delete();
      clear_fetch_open = 1'b0;
    end else begin
      bit due;
      if (s_axil_awvalid && s_axil_awready) clear_aw_cycle = cycle;
      if (s_axil_wvalid && s_axil_wready) clear_w_cycle = cycle;
      if (s_axil_bvalid && s_axil_bready) begin
        clear_writes++;
        clear_write_cycle = cycle;
      end

      if (m_axi_rvalid && m_axi_rready && m_axi_rid == 0 && m_axi_rlast && clear_fetch_open)
      begin
        clear_fetch_open = 1'b0;
        clear_fetch_last = cycle;
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 0 && clear_is_desc(m_axi_araddr))
        clear_fetch_open = 1'b1;
      if (entropy_valid && entropy_ready && clear_start == 0 && clear_fetch_last != 0)
        clear_start = cycle;

      // responses of ID 0 return in order
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 0 && clear_response_due.size() != 0)
      begin
        due = clear_response_due.pop_front();
        if (due && clear_watch) clear_record_b.push_back(cycle);
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == 0) begin
        clear_response_due.push_back(clear_is_record(m_axi_awaddr));
        if (clear_watch && clear_is_record(m_axi_awaddr)) begin
          clear_record_aw.push_back(cycle);
          clear_record_addr.push_back(m_axi_awaddr);
        end
      end
    end
  end

  function automatic void clear_arm();
    clear_fetch_last = 0;
    clear_start = 0;
    clear_record_aw.delete();
    clear_record_addr.delete();
    clear_record_b.delete();
  endfunction

  function automatic string clear_spec_name(input clear_spec_t spec);
    string job;
    job = spec.opcode == OpKeygen ? "keygen" : spec.opcode == OpEncaps ? "encaps" : "decaps";
    if (!spec.alarm) return $sformatf("%s, abort %0d cycles into the job, no alarm", job,
                                      spec.offset);
    if (spec.window)
      return $sformatf("%s, abort %0d cycles into the job, alarm %0d cycles after it (%0d %s)",
                       job, spec.offset, spec.delay, spec.early < 0 ? -spec.early : spec.early,
                       spec.early < 0 ? "after the calibrated record write"
                                      : "before the calibrated record write");
    return $sformatf("%s, abort %0d cycles into the job, alarm %0d cycles after it", job,
                     spec.offset, spec.delay);
  endfunction

  function automatic string clear_report(input clear_spec_t spec, input clear_run_t run);
    string record;
    string zero;
    record = $sformatf("%s record written %0d %s, first response in cycle %0d",
                       status_name(run.status), run.writes, run.writes == 1 ? "time" : "times",
                       run.response);
    if (run.zero_episodes == 0) zero = "ZEROIZING never read set";
    else zero = $sformatf("ZEROIZING read set in cycles %0d to %0d, clear in %0d (reads %0d apart)",
                          run.zero_first, run.zero_last, run.zero_end, run.read_gap);
    if (!spec.alarm)
      return $sformatf("CTRL write answered in cycle %0d, %s, %s", run.abort, record, zero);
    return $sformatf("CTRL write answered in cycle %0d, alarm rose in %0d, %s, %s", run.abort,
                     run.rise, record, zero);
  endfunction

  // raise alarm_i at the negedge after rising edge `delay` cycles past the B handshake
  task automatic clear_raise(input int unsigned writes, input int unsigned delay,
                             output longint unsigned rise, output longint unsigned fall);
    longint unsigned at;
    wait (clear_writes != writes);
    at = clear_write_cycle + delay;
    @(negedge clk);
    while (cycle < at + 1) @(negedge clk);
    alarm = 1'b1;
    rise = cycle - 1;
    repeat (ClearHigh) @(negedge clk);
    alarm = 1'b0;
    fall = cycle - 1;
    clear_alarm_done = 1'b1;
  endtask

  // bus, write beat and entropy logs as they stand once the stop limit has passed
  task automatic clear_mark(input int unsigned writes, output int unsigned bus,
                            output int unsigned wbeats, output int unsigned entropy);
    longint unsigned handshake;
    wait (clear_writes != writes);
    handshake = clear_aw_cycle > clear_w_cycle ? clear_aw_cycle : clear_w_cycle;
    @(negedge clk);
    while (cycle < handshake + ClearStopLimit + 1) @(negedge clk);
    bus = u_mem.store.bursts.size();
    wbeats = u_mem.store.wbeats.size();
    entropy = u_entropy.cfg.taken.size();
  endtask

  // STATUS read back to back until the alarm has fallen and BUSY, ZEROIZING and ALARM_IN are
  // clear, with the reads that saw ZEROIZING set
  task automatic clear_poll(input string what, output longint unsigned first,
                            output longint unsigned last, output longint unsigned clear,
                            output int unsigned episodes, output longint unsigned gap);
    logic [31:0] status;
    longint unsigned start;
    longint unsigned previous;
    bit high;
    first = 0;
    last = 0;
    clear = 0;
    episodes = 0;
    gap = 0;
    high = 1'b0;
    start = cycle;
    previous = cycle;
    forever begin
      reg_read(RegStatus, status);
      if (cycle - previous > gap) gap = cycle - previous;
      previous = cycle;
      if (status[3]) begin
        if (!high) episodes++;
        if (first == 0) first = cycle;
        last = cycle;
        high = 1'b1;
      end else if (high) begin
        clear = cycle;
        high = 1'b0;
      end
      if (clear_alarm_done && (status & 32'hE) == 0) return;
      if (cycle - start > ClearBudget) begin
        fail($sformatf("%s: STATUS 0x%08h %0d cycles after the abort", what, status,
                       cycle - start));
        return;
      end
    end
  endtask

  // the CTRL write with ABORT set and ENABLE clear, and the alarm after its B handshake
  task automatic clear_stop(input clear_spec_t spec, input string what, output clear_run_t run);
    int unsigned writes;
    longint unsigned rise;
    longint unsigned fall;
    int unsigned bus;
    int unsigned wbeats;
    int unsigned entropy;
    run = '{default: 0};
    while (clear_start == 0) begin
      @(posedge clk);
      if (cycle > ClearStartBudget + clear_write_cycle) begin
        fail({what, ": the job did not start"});
        return;
      end
    end
    run.start = clear_start;
    while (cycle < run.start + spec.offset) @(posedge clk);

    writes = clear_writes;
    clear_alarm_done = !spec.alarm;
    rise = 0;
    fall = 0;
    fork
      begin
        reg_write(ctx_reg(ClearCtx, CtxCtrl), 32'h2);
        clear_poll(what, run.zero_first, run.zero_last, run.zero_end, run.zero_episodes,
                   run.read_gap);
      end
      begin
        if (spec.alarm) clear_raise(writes, spec.delay, rise, fall);
      end
      begin
        clear_mark(writes, bus, wbeats, entropy);
      end
    join
    run.rise = rise;
    run.fall = fall;
    run.bus_mark = bus;
    run.wbeat_mark = wbeats;
    run.entropy_mark = entropy;
    run.abort = clear_write_cycle;
    run.writes = clear_record_aw.size();
    if (run.writes != 0) run.record = clear_record_aw[$];
    if (clear_record_b.size() != 0) run.response = clear_record_b[0];
  endtask

  // The status the record must carry. A record whose write response came back before the alarm
  // was seen stands, so with the alarm seen two or three cycles after its rise a response one
  // cycle or less after the rise keeps ABORT, one four or more cycles after it gives ALARM, and
  // only the two cycles between may go either way.
  function automatic int unsigned clear_expected(input clear_spec_t spec, input clear_run_t run,
                                                 input longint unsigned addr, input string what);
    dpk_tb_cpl_t cpl;
    int unsigned status;
    if (run.writes == 0) begin
      fail({what, ": no record written"});
      return spec.alarm ? StAlarm : StAbort;
    end
    foreach (clear_record_addr[i])
      if (clear_record_addr[i] != addr)
        fail($sformatf("%s: record written to 0x%08h, the job's slot is 0x%08h", what,
                       clear_record_addr[i], addr));
    if (clear_record_b.size() != run.writes)
      fail($sformatf("%s: %0d record writes, %0d responses", what, run.writes,
                     clear_record_b.size()));
    cpl = cpl_decode(u_mem.store.read64(addr), u_mem.store.read64(addr + 8));
    if (!spec.alarm) status = StAbort;
    else if (run.response <= run.rise + 1) status = StAbort;
    else if (run.response >= run.rise + 4) status = StAlarm;
    else status = cpl.status == StAbort ? StAbort : StAlarm;

    if (status == StAbort && run.writes != 1)
      fail($sformatf("%s: ABORT record written %0d times", what, run.writes));
    if (status == StAlarm && run.writes > 2)
      fail($sformatf("%s: record written %0d times", what, run.writes));
    if (status == StAlarm && run.record <= run.fall)
      fail($sformatf("%s: ALARM record written in cycle %0d, alarm_i fell in cycle %0d", what,
                     run.record, run.fall));
    if (spec.alarm && run.zero_last <= run.rise)
      fail($sformatf("%s: ZEROIZING not seen set after the alarm rose in cycle %0d", what,
                     run.rise));
    return status;
  endfunction

  // drain: nothing open, no request but the record and no entropy word after the stop limit,
  // and every later write beat outside the record drained with WDATA and WSTRB zero
  function automatic void clear_drained(input clear_run_t run, input string what);
    if (u_mem.outstanding() != 0)
      fail($sformatf("%s: %0d memory transactions open after the record", what,
                     u_mem.outstanding()));
    for (int unsigned i = run.bus_mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (!b.write || !clear_is_record(b.addr))
        fail($sformatf("%s: %s burst at 0x%08h more than %0d cycles after the abort", what,
                       b.write ? "write" : "read", b.addr, ClearStopLimit));
    end
    for (int unsigned i = run.wbeat_mark; i < u_mem.store.wbeats.size(); i++) begin
      dpk_tb_wbeat_t w;
      w = u_mem.store.wbeats[i];
      if (!clear_is_record(w.addr) && (w.strb != '0 || w.data != '0))
        fail($sformatf("%s: write beat at 0x%08h with WSTRB 0x%02h after the stop", what, w.addr,
                       w.strb));
    end
    if (u_entropy.cfg.taken.size() != run.entropy_mark)
      fail($sformatf("%s: %0d entropy words taken more than %0d cycles after the abort", what,
                     u_entropy.cfg.taken.size() - run.entropy_mark, ClearStopLimit));
  endfunction

  // the block's state once the stopped job's record is taken
  task automatic clear_after_record(input clear_spec_t spec, input int unsigned status,
                                    input string what);
    reg_expect(RegStatus, {31'd0, spec.alarm}, 32'h0000_0F0F, {what, ": STATUS"});
    reg_expect(RegIrqStatus, {15'd0, spec.alarm, 16'd0}, 32'h0001_0000, {what, ": IRQ_STATUS"});
    if (irq !== spec.alarm) fail($sformatf("%s: irq_o is %b", what, irq));
    reg_expect(ctx_reg(ClearCtx, CtxCtrl), 32'h0, 32'h3, {what, ": CTRL"});
    reg_expect(ctx_reg(ClearCtx, CtxStatus), {16'd0, 8'(status), 8'd0}, 32'h0000_FF03,
               {what, ": context STATUS"});
    reg_expect(ctx_reg(ClearCtx, CtxDescHead), fw_desc_tail[ClearCtx], 32'hFFFF,
               {what, ": DESC_HEAD"});
    reg_expect(ctx_reg(ClearCtx, CtxCplTail), fw_cpl_head[ClearCtx], 32'hFFFF,
               {what, ": CPL_TAIL advanced once"});
  endtask

  // the next descriptor waits for ALARM_CLEAR
  task automatic clear_held(input string what);
    int unsigned mark;
    int unsigned taken;
    mark = bus_mark();
    taken = u_entropy.cfg.taken.size();
    expect_quiet(ClearCtx, ClearQuiet, {what, ": before ALARM_CLEAR"});
    if (bus_mark() != mark) fail({what, ": memory traffic before ALARM_CLEAR"});
    if (u_entropy.cfg.taken.size() != taken) fail({what, ": entropy taken before ALARM_CLEAR"});
    reg_expect(RegStatus, 32'h1, 32'hF, {what, ": STATUS before ALARM_CLEAR"});
    reg_expect(ctx_reg(ClearCtx, CtxStatus), 32'h2, 32'h3, {what, ": pending before ALARM_CLEAR"});
    reg_write(RegAlarmClear, 32'h1);
    reg_expect(RegStatus, 32'h0, 32'h1, {what, ": STATUS after ALARM_CLEAR"});
  endtask

  // A job stopped by the abort and, where the plan says, the alarm, then a job run to its end
  // and compared with the model. The keys of a finished key generation are returned, the key of
  // a finished encapsulation or decapsulation in result.
  task automatic clear_run(input clear_spec_t spec, inout kg_job_t keys, output clear_run_t run,
                           output kem_result_t result);
    kg_job_t keygen;
    kem_job_t kem;
    kg_record_t rec;
    longint unsigned cpl_addr;
    int unsigned status;
    string what;
    what = clear_spec_name(spec);
    run = '{default: 0};
    result = '{default: 0};

    for (int phase = 0; phase < 2; phase++) begin
      string label;
      label = phase == 0 ? what : {what, ", next job"};
      if (phase == 0) begin
        clear_arm();
        // the same entropy words in every stopped job, so that it meets the abort in the same
        // place as the calibration
        u_entropy.cfg.restart = 1'b1;
      end else begin
        reg_write(ctx_reg(ClearCtx, CtxCtrl), 32'h1);
      end
      if (spec.opcode == OpKeygen) begin
        kg_post(ClearCtx, ClearSet, keygen, 1'b0);
        cpl_addr = fw_cpl_base[ClearCtx] + 16 * fw_cpl_head[ClearCtx];
        doorbell(ClearCtx);
      end else begin
        kem = kem_make(keys, spec.opcode, 0, 1'b1, 1'b1, phase == 0 ? "stopped" : "next");
        kem_post(kem);
        cpl_addr = kem.cpl_addr;
      end

      if (phase == 0) begin
        clear_stop(spec, what, run);
        status = clear_expected(spec, run, cpl_addr, what);
        run.status = status;
        clear_drained(run, what);
      end else begin
        if (spec.alarm) clear_held(label);
        status = StOk;
      end

      if (spec.opcode == OpKeygen) kg_collect(keygen, status, KgJobBudget, rec);
      else kem_collect(kem, status, rec, result);

      if (phase == 0) clear_after_record(spec, status, label);
      else reg_expect(ctx_reg(ClearCtx, CtxCplTail), fw_cpl_head[ClearCtx], 32'hFFFF,
                      {label, ": CPL_TAIL advanced once"});
    end
    if (spec.opcode == OpKeygen) keys = keygen;
    wait_cycles(4);
    if (irq !== 1'b0) fail({what, ": irq_o high after the next job"});
    reg_expect(RegStatus, 32'h0, 32'hF, {what, ": STATUS after the next job"});

    $display("alarm clear: %s: %s", what, clear_report(spec, run));
  endtask

  // An abort of a running job at n = 1,200 with an alarm that rises 0 to 3 cycles after the
  // CTRL write's B handshake, at several points of a key generation and once in an
  // encapsulation and a decapsulation, then with the alarm swept over the end of the job-end
  // sweep, found from a calibration run of the abort alone. Every stopped job is followed by a
  // job that waits for ALARM_CLEAR and is compared with the model.
  task automatic test_alarm_clear();
    clear_spec_t plan[$];
    clear_spec_t spec;
    clear_run_t run;
    kg_job_t keys;
    kem_result_t result;
    kem_result_t encaps;
    longint unsigned calibrated[$];
    int unsigned runs;
    int unsigned alarms;
    int unsigned stands;
    int unsigned rewrites;
    int unsigned window_alarms;
    int unsigned window_stands;
    longint unsigned zero_min;
    longint unsigned zero_max;

    kg_load(ClearSet, 1200, 10, 10, 3, 1, 1, 1);
    cycle_budget = 4000000;
    u_mem.cfg.zero_wait();
    u_entropy.cfg.valid_pct = 100;
    u_key.cfg.allow_withdraw = 1'b1;
    reg_poll(RegStatus, 32'hF, 32'h0, 20000, "zeroization after reset");
    kg_open(ClearCtx);
    clear_watch = 1'b1;

    // calibration, twice, because the window relies on a repeatable record cycle
    for (int i = 0; i < 2; i++)
      plan.push_back('{OpKeygen, ClearCalibrationOffset, 1'b0, 0, 1'b1, 1'b0, 0});

    runs = 0;
    alarms = 0;
    stands = 0;
    rewrites = 0;
    window_alarms = 0;
    window_stands = 0;
    zero_min = '1;
    zero_max = 0;
    while (plan.size() != 0) begin
      spec = plan.pop_front();
      clear_run(spec, keys, run, result);
      runs++;
      if (spec.opcode == OpEncaps) encaps = result;
      if (spec.opcode == OpDecaps)
        kem_expect_same_key(clear_spec_name(spec), encaps, result);
      if (spec.alarm) begin
        if (run.status == StAlarm) alarms++;
        else stands++;
        if (run.writes > 1) rewrites++;
        if (spec.window && run.status == StAlarm) window_alarms++;
        if (spec.window && run.status == StAbort) window_stands++;
        if (run.zero_end - run.zero_first < zero_min) zero_min = run.zero_end - run.zero_first;
        if (run.zero_end - run.zero_first > zero_max) zero_max = run.zero_end - run.zero_first;
      end

      if (spec.calibration) calibrated.push_back(run.record - run.abort);
      if (calibrated.size() != 2 || !spec.calibration) continue;

      // the rest of the plan, once the record cycle is known
      if (calibrated[0] != calibrated[1])
        fail($sformatf("calibration: record written %0d and %0d cycles after the abort",
                       calibrated[0], calibrated[1]));
      $display("alarm clear: calibration, record written %0d cycles after the abort",
               calibrated[1]);
      foreach (ClearOffsets[i])
        for (int unsigned delay = 0; delay < ClearDelays; delay++)
          plan.push_back('{OpKeygen, ClearOffsets[i], 1'b1, delay, 1'b0, 1'b0, 0});
      for (int early = ClearWindowEarly; early >= -ClearWindowLate; early--)
        plan.push_back('{OpKeygen, ClearCalibrationOffset, 1'b1,
                         int'(calibrated[1]) - early, 1'b0, 1'b1, early});
      for (int unsigned delay = 0; delay < ClearDelays; delay++)
        plan.push_back('{OpEncaps, ClearKemOffset, 1'b1, delay, 1'b0, 1'b0, 0});
      for (int unsigned delay = 0; delay < ClearDelays; delay++)
        plan.push_back('{OpDecaps, ClearKemOffset, 1'b1, delay, 1'b0, 1'b0, 0});
      kg_jobs_expected = 2 * (runs + plan.size());
    end

    $display("alarm clear: %0d runs, %0d ALARM records, %0d of them written twice", runs,
             alarms, rewrites);
    $display("alarm clear: %0d ABORT records stood, the window gave %0d ALARM and %0d ABORT",
             stands, window_alarms, window_stands);
    $display("alarm clear: ZEROIZING read set for %0d to %0d cycles after an alarm", zero_min,
             zero_max);
    if (window_alarms == 0) fail("no alarm in the window gave an ALARM record");
    if (window_stands == 0) fail("no alarm in the window came after the record's response");
    kem_finish();
  endtask
`endif
