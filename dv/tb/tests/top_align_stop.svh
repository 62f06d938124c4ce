  bit align_stop_watch = 1'b0;
  bit align_stop_seen = 1'b0;
  bit align_stop_held = 1'b0;

  // The drain's first cycle, and whether the aligner held a word as the route's enable fell there.
  // The watch runs as a thread of the test, so the other tests keep their random sequences.
  task automatic align_stop_monitor();
    while (align_stop_watch) begin
      @(posedge clk);
      if (rst_n && !align_stop_seen && dut.u_seq.stop_q) begin
        align_stop_seen = 1'b1;
        align_stop_held = dut.u_route.u_align.out0_q.valid;
      end
    end
  endtask

  localparam dpk_unit_vec_t AlignStopReadEk = dpk_unit_vec_t'((1 << UnitDma) | (1 << UnitPrng)
      | (1 << UnitKeccak) | (1 << UnitRoute));

  // An encapsulation is stopped while the sponge permutes in the middle of ek and the aligner
  // holds the next word. Aborts and alarms alternate until each has met a held word twice. Every
  // stopped job must leave the aligner empty, and the encapsulation that follows it must agree
  // with the model.
  task automatic test_align_stop();
    int unsigned ctx;
    int unsigned held[2];
    int unsigned stalled;
    int unsigned tries;
    longint unsigned start;
    cycle_budget = 1500000;
    load_cases();
    fair_reset();
    admission_watch = 1'b1;
    ctx = $urandom_range(NumCtx - 1);
    put_param(ctx, 0, param_small);
    ctx_open(ctx, 16, 16);
    u_mem.cfg.backpressure(80);
    u_entropy.cfg.valid_pct = 80;
    post_slot_job(ctx, OpKeygen, 0, 0, 0, 0, 32'hCD00_0000 | ctx, StOk);
    finish_job(cjobs.size() - 1, "key pair");

    held = '{0, 0};
    tries = 0;
    while ((held[0] < 2 || held[1] < 2) && tries < 16) begin
      bit alarm_cause;
      string what;
      alarm_cause = tries % 2;
      what = $sformatf("%s %0d", alarm_cause ? "alarm" : "abort", tries);
      tries++;
      post_slot_job(ctx, OpEncaps, 1, 0, 0, desc_flags(0, 1'b0, 1'b1, 1'b0),
                    32'hCD01_0000 | (tries << 8) | ctx, alarm_cause ? StAlarm : StAbort);

      // three cycles of a held word in the ek read, which only the sponge's permutation gives
      start = cycle;
      stalled = 0;
      while (stalled < 3 && cycle - start < 200000) begin
        @(posedge clk);
        if (dut.seq_all_unit_en == AlignStopReadEk && dut.u_route.u_align.out0_q.valid
            && !dut.u_route.align_out_ready)
          stalled++;
        else stalled = 0;
      end
      if (stalled < 3) fail($sformatf("%s: the aligner never waited on the sponge", what));

      align_stop_seen = 1'b0;
      align_stop_watch = 1'b1;
      fork
        align_stop_monitor();
      join_none
      if (alarm_cause) begin
        @(negedge clk);
        alarm = 1'b1;
        start = cycle;
        while (!align_stop_seen && cycle - start < 1000) @(posedge clk);
        wait_cycles(20);
        alarm = 1'b0;
      end else begin
        reg_write(ctx_reg(ctx, CtxCtrl), 32'h3);
      end
      finish_job(cjobs.size() - 1, what);
      align_stop_watch = 1'b0;
      if (!align_stop_seen) fail($sformatf("%s: the job did not stop", what));
      else if (align_stop_held) held[alarm_cause]++;
      $display("align stop: %s %s a held word", what, align_stop_held ? "met" : "missed");
      if (dut.u_route.u_align.busy_q || dut.u_route.u_align.out0_q.valid)
        fail($sformatf("%s: the aligner is not empty after the stop", what));

      if (alarm_cause) begin
        reg_expect(RegStatus, 32'h1, 32'h3, "STATUS after the alarm");
        reg_write(RegAlarmClear, 32'h1);
        reg_poll(RegStatus, 32'hB, 32'h0, 100000, "alarm cleared and zeroization done");
      end else begin
        reg_expect(ctx_reg(ctx, CtxCtrl), 32'h0, 32'h3, "CTRL after the abort");
        reg_write(ctx_reg(ctx, CtxCtrl), 32'h1);
      end

      post_slot_job(ctx, OpEncaps, 2, 0, 0, desc_flags(0, 1'b0, 1'b1, 1'b0),
                    32'hCD02_0000 | (tries << 8) | ctx, StOk);
      finish_job(cjobs.size() - 1, $sformatf("encapsulation after the %s", what));
    end
    if (held[0] < 2 || held[1] < 2)
      fail($sformatf("%0d aborts and %0d alarms met a held word in %0d tries, 2 of each wanted",
                     held[0], held[1], tries));
    admission_watch = 1'b0;
  endtask
