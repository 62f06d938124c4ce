  // one job on the slot buffers, run to its record
  task automatic run_slot_job(input int unsigned ctx, input int unsigned opcode,
                              input int unsigned slot, input int unsigned kg, input int unsigned enc,
                              input int unsigned flags, input int unsigned tag,
                              output dpk_tb_cpl_t cpl);
    dpk_tb_desc_t d;
    int unsigned desc_index;
    d = slot_desc(ctx, opcode, slot, kg, enc, flags, tag);
    post(ctx, desc_block(d), desc_index);
    wait_cpl(ctx, cpl, 400000);
    expect_cpl(cpl, ctx, tag, StOk, opcode, desc_index, $sformatf("opcode %0d flags 0x%02h", opcode,
                                                                  flags));
  endtask

  // jobs of every operation at every lane count
  task automatic run_every_operation(input int unsigned ctx);
    dpk_tb_cpl_t cpl;
    int unsigned slot;
    put_param(ctx, 0, param_small);
    ctx_open(ctx, 16, 16);
    slot = 0;
    for (int unsigned lanes = 0; lanes < 3; lanes++) begin
      int unsigned kg;
      kg = slot;
      run_slot_job(ctx, OpKeygen, slot, 0, 0, desc_flags(lanes, 1'b0, 1'b0, 1'b0),
                   32'hD0E0_0000 + slot, cpl);
      slot++;
      run_slot_job(ctx, OpEncaps, slot, kg, 0, desc_flags(lanes, 1'b0, 1'b1, 1'b1),
                   32'hD0E0_0000 + slot, cpl);
      slot++;
      run_slot_job(ctx, OpDecaps, slot, kg, slot - 1, desc_flags(lanes, 1'b0, 1'b1, 1'b1),
                   32'hD0E0_0000 + slot, cpl);
      slot++;
    end
  endtask

  // after jobs, nothing outside the host moves while the rings are empty
  task automatic test_power();
    int unsigned enabled_cycles;
    int unsigned cs_cycles;
    int unsigned taken;
    int unsigned mark;
    int unsigned beats;
    longint unsigned gated_edges;
    cycle_budget = 1000000;
    load_cases();
    u_mem.cfg.backpressure(80);
    u_key.cfg.ready_pct = 50;
    run_every_operation(2);
    reg_write(ctx_reg(2, CtxIrq), 32'h3);
    wait_cycles(50);

    taken = u_entropy.cfg.taken.size();
    mark = bus_mark();
    beats = u_key.cfg.beats.size();
    gated_edges = dut.u_power_chk.gated_edges();
    if (gated_edges == 0) fail("the power checker counted no gated clock edges in the jobs");
    enabled_cycles = 0;
    cs_cycles = 0;
    repeat (10000) begin
      @(posedge clk);
      if (dut.seq_all_unit_en != '0) enabled_cycles++;
      if (dut.ram_any_cs != 1'b0) cs_cycles++;
      if (entropy_ready || key_valid || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)
        fail("a port active while idle");
    end
    if (enabled_cycles != 0) fail($sformatf("unit enables high in %0d idle cycles", enabled_cycles));
    gated_edges = dut.u_power_chk.gated_edges() - gated_edges;
    if (gated_edges != 0) fail($sformatf("%0d gated clock edges in the idle cycles", gated_edges));
    if (cs_cycles != 0) fail($sformatf("RAM chip selects high in %0d idle cycles", cs_cycles));
    if (u_entropy.cfg.taken.size() != taken) fail("entropy words taken while idle");
    if (bus_mark() != mark) fail("memory traffic while idle");
    if (u_key.cfg.beats.size() != beats) fail("key beats while idle");
    if (irq !== 1'b0) fail("irq_o high while idle");
    if (dut.u_power_chk.idle_cycles < 10000) fail("the power checker did not watch the idle cycles");
    if (dut.u_power_chk.errors != 0) fail("power checker errors");
    $display("power: %0d jobs, then %0d enabled and %0d chip select cycles in 10000 idle cycles",
             jobs_checked, enabled_cycles, cs_cycles);
    $display("power: %0d gated clock edges in the idle cycles", gated_edges);
  endtask

  // the step checker compares every cycle of every job with the step table
  task automatic test_power_steps();
    dpk_tb_cpl_t cpl;
    int unsigned slot;
    cycle_budget = 1000000;
    load_cases();
    u_entropy.cfg.valid_pct = 70;
    u_mem.cfg.backpressure(80);
    run_every_operation(3);

    // a job stopped early drains and zeroizes
    start_keygen(4, 32'hD0E1_0004, slot);
    wait_cycles(4000);
    reg_write(ctx_reg(4, CtxCtrl), 32'h3);
    wait_cpl(4, cpl, 40000);
    expect_cpl(cpl, 4, 32'hD0E1_0004, StAbort, OpKeygen, slot, "abort");

    if (dut.u_power_chk.job_cycles == 0) fail("the power checker saw no job cycles");
    if (dut.u_power_chk.gate_cycles == 0) fail("the power checker compared no gated clocks");
    if (dut.u_power_chk.errors != 0)
      fail($sformatf("%0d step table violations", dut.u_power_chk.errors));
    $display("power: %0d job cycles compared with the step table", dut.u_power_chk.job_cycles);
    $display("power: %0d cycles of gated clocks compared with it", dut.u_power_chk.gate_cycles);
  endtask
