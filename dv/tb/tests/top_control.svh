  // abort of an empty context and of one that is pending but skipped
  task automatic test_abort_idle();
    int unsigned slot;
    int unsigned mark;
    dpk_tb_cpl_t cpl;
    logic [31:0] data;

    ctx_open(3, 8, 8);
    reg_write(ctx_reg(3, CtxCtrl), 32'h3);
    reg_poll(ctx_reg(3, CtxCtrl), 32'h3, 32'h0, 2000, "abort of an empty context");
    expect_quiet(3, 100, "abort of an empty context");

    // a full completion ring keeps context 4 pending
    ctx_open(4, 8, 2, 1'b0);
    fw_cpl_head[4] = 1;
    reg_write(ctx_reg(4, CtxCplHead), 32'h1);
    reg_write(ctx_reg(4, CtxCtrl), 32'h1);
    mark = bus_mark();
    post(4, quick_desc(4, 32'hAB00_0004), slot);
    wait_cycles(300);
    reg_expect(ctx_reg(4, CtxStatus), 32'h6, 32'h7, "pending with a full completion ring");
    reg_write(ctx_reg(4, CtxCtrl), 32'h3);
    reg_poll(ctx_reg(4, CtxCtrl), 32'h3, 32'h0, 2000, "abort of a skipped context");
    reg_expect(ctx_reg(4, CtxDescHead), 32'h0, '1, "head after the abort");
    reg_expect(ctx_reg(4, CtxStatus), 32'h2, 32'h3, "descriptor still pending after the abort");
    if (bus_mark() != mark) fail("skipped context caused memory traffic");

    // freeing the ring alone does not restart a disabled context
    fw_cpl_head[4] = 0;
    reg_write(ctx_reg(4, CtxCplHead), 32'h0);
    expect_quiet(4, 300, "disabled context with a free ring");
    reg_write(ctx_reg(4, CtxCtrl), 32'h1);
    wait_cpl(4, cpl);
    expect_cpl(cpl, 4, 32'hAB00_0004, StDesc, 0, 0, "pending job after the abort");
    check_shell_traffic(mark, "abort");
    reg_read(ctx_reg(4, CtxStatus), data);
    if (data[1]) fail("context 4 still pending after its job");
  endtask

  // keygen jobs that run long enough to meet an abort or an alarm
  task automatic start_keygen(input int unsigned ctx, input int unsigned tag,
                              output int unsigned slot);
    load_cases();
    put_param(ctx, 0, param_hqc1);
    ctx_open(ctx, 8, 8);
    post(ctx, desc_block(job_desc(ctx, OpKeygen, tag)), slot);
    reg_poll(ctx_reg(ctx, CtxStatus), 32'h1, 32'h1, 5000, "keygen job running");
    reg_expect(RegStatus, {20'd0, 4'(ctx), 8'h04}, 32'h0000_0F04, "busy with the active context");
  endtask

  task automatic test_abort_run();
    int unsigned slot;
    dpk_tb_cpl_t cpl;
    cycle_budget = 400000;
    u_entropy.cfg.valid_pct = 70;
    start_keygen(6, 32'hAB00_0006, slot);
    wait_cycles(2000);
    u_key.cfg.allow_withdraw = 1'b1;
    reg_write(ctx_reg(6, CtxCtrl), 32'h3);
    wait_cpl(6, cpl, 20000);
    expect_cpl(cpl, 6, 32'hAB00_0006, StAbort, OpKeygen, slot, "abort of a running keygen");
    reg_expect(ctx_reg(6, CtxCtrl), 32'h0, 32'h3, "CTRL after the abort");
    reg_expect(ctx_reg(6, CtxStatus), 32'h0, 32'h1, "not running after the abort");

    // the engine takes the next job of another context
    ctx_open(7, 8, 8);
    run_error_case(7, quick_desc(7, 32'hAB00_0007), StDesc, "job after the abort");

    // clearing ENABLE alone lets the running job finish
    start_keygen(8, 32'hAB00_0008, slot);
    reg_write(ctx_reg(8, CtxCtrl), 32'h0);
    post(8, quick_desc(8, 32'hAB01_0008), slot);
    wait_cpl(8, cpl, 200000);
    expect_cpl(cpl, 8, 32'hAB00_0008, StOk, OpKeygen, 0, "keygen after ENABLE cleared");
    expect_quiet(8, 500, "disabled context with a pending descriptor");
    reg_expect(ctx_reg(8, CtxStatus), 32'h2, 32'h3, "descriptor pending on the disabled context");
  endtask

  // alarm with an idle engine: admission waits for the clear
  task automatic test_alarm_idle();
    int unsigned slot;
    int unsigned mark;
    dpk_tb_cpl_t cpl;
    logic [31:0] data;

    ctx_open(1, 8, 8, 1'b1, 1'b0);
    reg_write(ctx_reg(1, CtxWinBase), 32'(region(1)));
    alarm = 1'b1;
    wait_cycles(10);
    reg_expect(RegStatus, 32'h3, 32'h3, "STATUS with alarm");
    reg_expect(RegIrqStatus, 32'h1_0000, 32'h1_0000, "IRQ_STATUS alarm bit");
    if (irq !== 1'b1) fail("irq_o low with the alarm latched");

    mark = bus_mark();
    post(1, quick_desc(1, 32'hA1A0_0001), slot);
    expect_quiet(1, 1000, "admission during alarm");
    reg_write(RegAlarmClear, 32'h1);
    wait_cycles(20);
    reg_expect(RegStatus, 32'h1, 32'h1, "alarm stays latched while the input is high");

    alarm = 1'b0;
    wait_cycles(10);
    reg_expect(RegStatus, 32'h1, 32'h3, "alarm latched with the input low");
    expect_quiet(1, 500, "admission before the clear");
    if (bus_mark() != mark) fail("memory traffic during the alarm");
    if (irq !== 1'b1) fail("irq_o dropped before the clear");

    reg_write(RegAlarmClear, 32'h1);
    wait_cycles(4);
    reg_expect(RegStatus, 32'h0, 32'h3, "STATUS after the clear");
    reg_expect(RegIrqStatus, 32'h0, 32'h1_0000, "IRQ_STATUS after the clear");
    wait_cpl(1, cpl);
    expect_cpl(cpl, 1, 32'hA1A0_0001, StDesc, 0, slot, "job held over the alarm");
    reg_expect(ctx_reg(1, CtxDescBase), 32'(region(1)), '1, "DESC_BASE kept over the alarm");
    reg_expect(ctx_reg(1, CtxWinBase), 32'(region(1)), '1, "WIN_BASE kept over the alarm");
    reg_read(ctx_reg(1, CtxCtrl), data);
    if (!data[0]) fail("alarm cleared ENABLE");
    wait_cycles(4);
    if (irq !== 1'b0) fail("irq_o high after the clear with IRQ_EN low");

    // reset clears a latched alarm once the input is low
    alarm = 1'b1;
    wait_cycles(10);
    reg_expect(RegStatus, 32'h1, 32'h1, "alarm latched before the reset");
    reset_len = 4;
    reset_at = cycle + 5;
    wait (rst_n == 1'b0);
    alarm = 1'b0;
    wait (rst_n == 1'b1);
    reg_expect(RegStatus, 32'h0, 32'h3, "alarm state after reset");
    reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after reset");
    ctx_open(1, 8, 8);
    post(1, quick_desc(1, 32'hA1A0_0010), slot);
    wait_cpl(1, cpl);
    expect_cpl(cpl, 1, 32'hA1A0_0010, StDesc, 0, slot, "job after reset without a clear");

    // alarm during the zeroization that follows reset
    reset_len = 4;
    reset_at = cycle + 10;
    wait (rst_n == 1'b0);
    wait (rst_n == 1'b1);
    alarm = 1'b1;
    wait_cycles(10);
    reg_expect(RegStatus, 32'h3, 32'h3, "alarm latched during the zeroization");
    reg_poll(RegStatus, 32'h8, 32'h0, 20000, "zeroization with the alarm high");
    ctx_open(1, 8, 8);
    post(1, quick_desc(1, 32'hA1A0_0011), slot);
    alarm = 1'b0;
    expect_quiet(1, 500, "admission before the clear after reset");
    reg_write(RegAlarmClear, 32'h1);
    wait_cpl(1, cpl);
    expect_cpl(cpl, 1, 32'hA1A0_0011, StDesc, 0, slot, "job after the alarm at reset");
  endtask

  // alarm in the middle of a keygen
  task automatic test_alarm_run();
    int unsigned slot;
    dpk_tb_cpl_t cpl;
    cycle_budget = 400000;
    start_keygen(2, 32'hA1A0_0002, slot);
    wait_cycles(3000);
    u_key.cfg.allow_withdraw = 1'b1;
    alarm = 1'b1;
    wait_cycles(200);
    if (key_valid) fail("key port valid during the alarm");

    // the record waits for the input to fall
    expect_quiet(2, 500, "record while the alarm input is high");
    alarm = 1'b0;
    wait_cpl(2, cpl, 20000);
    expect_cpl(cpl, 2, 32'hA1A0_0002, StAlarm, OpKeygen, slot, "alarm during keygen");
    if (u_mem.outstanding() != 0) fail("memory transactions left open after the alarm");
    reg_write(RegAlarmClear, 32'h1);
    reg_expect(RegStatus, 32'h0, 32'h3, "STATUS after the clear");
    ctx_open(3, 8, 8);
    run_error_case(3, quick_desc(3, 32'hA1A0_0003), StDesc, "job after the alarm");
  endtask

  // all sixteen contexts pending while the first fetch is held on the bus
  task automatic test_round_robin();
    int unsigned slot;
    int unsigned order[$];
    int unsigned seen[NumCtx];
    int unsigned mark;
    cycle_budget = 300000;

    u_mem.cfg.ar_hold = 1'b1;
    ctx_open(0, 4, 8);
    post(0, quick_desc(0, 32'h5000_0000), slot, 1'b0);
    post(0, quick_desc(0, 32'h5001_0000), slot);
    wait_cycles(100);
    for (int unsigned ctx = 1; ctx < NumCtx; ctx++) begin
      ctx_open(ctx, 4, 8);
      post(ctx, quick_desc(ctx, 32'h5000_0000 + ctx), slot, 1'b0);
      post(ctx, quick_desc(ctx, 32'h5001_0000 + ctx), slot);
    end
    mark = u_mem.store.wbeats.size();
    u_mem.cfg.ar_hold = 1'b0;

    // completions in admission order
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      reg_poll(ctx_reg(ctx, CtxCplTail), 32'hFFFF, 32'h2, 40000,
               $sformatf("context %0d completions", ctx));
    end
    foreach (seen[i]) seen[i] = 0;
    for (int unsigned i = mark; i < u_mem.store.wbeats.size(); i++) begin
      dpk_tb_wbeat_t beat;
      longint unsigned offset;
      beat = u_mem.store.wbeats[i];
      offset = (beat.addr - MemBase) % RegionBytes;
      if (offset >= OffCpl && offset < OffCplEnd && offset % 16 == 0)
        order.push_back((beat.addr - MemBase) / RegionBytes);
    end
    if (order.size() != 2 * NumCtx)
      fail($sformatf("%0d completion records written, expected %0d", order.size(), 2 * NumCtx));
    foreach (order[i]) begin
      if (order[i] != i % NumCtx)
        fail($sformatf("completion %0d from context %0d, expected %0d", i, order[i], i % NumCtx));
    end
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        dpk_tb_cpl_t cpl;
        wait_cpl(ctx, cpl);
        expect_cpl(cpl, ctx, (j == 0 ? 32'h5000_0000 : 32'h5001_0000) + ctx, StDesc, 0, j,
                   $sformatf("context %0d job %0d", ctx, j));
      end
    end
    check_shell_traffic(0, "round robin");
  endtask

  // nothing outside the host moves with every ring empty
  task automatic test_idle();
    int unsigned enabled_cycles;
    int unsigned cs_cycles;
    int unsigned taken;
    int unsigned mark;

    reg_poll(RegStatus, 32'h8, 32'h0, 20000, "zeroization after reset");
    for (int unsigned ctx = 0; ctx < NumCtx; ctx += 5) ctx_open(ctx, 8, 8);
    wait_cycles(50);
    taken = u_entropy.cfg.taken.size();
    mark = bus_mark();
    enabled_cycles = 0;
    cs_cycles = 0;
    repeat (10000) begin
      @(posedge clk);
      if (dut.seq_all_unit_en != '0) enabled_cycles++;
      if (dut.ram_any_cs != 1'b0) cs_cycles++;
    end
    if (enabled_cycles != 0) fail($sformatf("unit enables high in %0d idle cycles", enabled_cycles));
    if (cs_cycles != 0) fail($sformatf("RAM chip selects high in %0d idle cycles", cs_cycles));
    if (u_entropy.cfg.taken.size() != taken) fail("entropy words taken while idle");
    if (bus_mark() != mark) fail("memory traffic while idle");
    if (irq !== 1'b0) fail("irq_o high while idle");
    $display("idle: %0d enabled cycles, %0d chip select cycles in 10000", enabled_cycles,
             cs_cycles);
  endtask

  // an alarm before the record's write response turns the record into ALARM
  task automatic test_alarm_record(input bit hold_response);
    int unsigned slot;
    dpk_tb_cpl_t cpl;
    cycle_budget = 100000;
    ctx_open(2, 8, 8);

    // hold the record write at its address or at its response
    if (hold_response) u_mem.cfg.b_valid_pct = 0;
    else u_mem.cfg.aw_hold = 1'b1;
    post(2, quick_desc(2, 32'hA1A0_0022), slot);
    if (hold_response) while (u_mem.store.wbeats.size() < 2) @(posedge clk);
    else while (!m_axi_awvalid) @(posedge clk);
    wait_cycles(5);

    alarm = 1'b1;
    wait_cycles(50);
    u_mem.cfg.aw_hold = 1'b0;
    u_mem.cfg.b_valid_pct = 100;
    wait_cycles(300);
    if (u_mem.outstanding() != 0) fail("record write not drained");
    reg_expect(ctx_reg(2, CtxCplTail), 32'h0, '1, "CPL_TAIL while the alarm input is high");

    alarm = 1'b0;
    wait_cpl(2, cpl);
    expect_cpl(cpl, 2, 32'hA1A0_0022, StAlarm, 0, slot, "record caught by the alarm");
    reg_expect(ctx_reg(2, CtxCplTail), 32'h1, '1, "CPL_TAIL advanced once");
    reg_expect(ctx_reg(2, CtxStatus), 32'h0700, 32'hFF00, "last status ALARM");
    reg_write(RegAlarmClear, 32'h1);
    reg_expect(RegStatus, 32'h0, 32'h1, "alarm cleared");

    // the context goes on after the clear
    run_error_case(2, quick_desc(2, 32'hA1A0_0023), StDesc, "job after the record alarm");
  endtask
