  // reset in the middle of traffic, with the bus models reset alongside
  task automatic test_reset();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned slot;
    int unsigned mark;
    dpk_tb_cpl_t cpl;
    cycle_budget = 400000;
    load_cases();

    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned resets;
      resets = reset_count;

      // traffic on three contexts, a keygen in the last round
      u_mem.cfg.backpressure(50);
      u_axil.order = 3;
      for (int unsigned ctx = 0; ctx < 3; ctx++) begin
        ctx_open(ctx, 8, 8);
        for (int unsigned j = 0; j < 5; j++)
          post(ctx, quick_desc(ctx, 32'hE000_0000 + 256 * round + 16 * ctx + j), slot, j == 4);
      end
      if (round == 3) begin
        put_param(3, 0, param_hqc1);
        ctx_open(3, 8, 8);
        post(3, desc_block(job_desc(3, OpKeygen, 32'hE300_0000)), slot);
      end
      reset_len = 3 + round * 5;
      reset_at = cycle + 40 + $urandom_range(300) + (round == 3 ? 3000 : 0);
      while (reset_count == resets && rst_n) begin
        reg_read(ctx_reg(round % 3, CtxCplTail), data);
        if (rst_n) reg_write(RegReseedLimit, 32'h100 + round);
      end

      // quiet ports while in reset, checked every cycle by the bus models
      wait (rst_n == 1'b1);

      // an access in the first cycle after reset
      if (round % 2 == 0) begin
        u_axil.read32(RegId, data, resp, 1'b1);
        if (resp !== RespOkay || data !== BlockId)
          fail($sformatf("first read after reset: resp %b data 0x%08h", resp, data));
      end else begin
        u_axil.write32(RegEntropyCutoff, 32'h33, resp, 4'hF, 1'b1);
        if (resp !== RespOkay) fail($sformatf("first write after reset: resp %b", resp));
        reg_expect(RegEntropyCutoff, 32'h33, '1, "write in the first cycle after reset");
        reg_write(RegEntropyCutoff, 32'd16);
      end

      // registers are back at their reset values
      mark = bus_mark();
      u_mem.cfg.zero_wait();
      reg_expect(RegReseedLimit, ResetReseedLimit, '1, "RESEED_LIMIT after reset");
      reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after reset");
      for (int unsigned ctx = 0; ctx < 4; ctx++) begin
        reg_expect(ctx_reg(ctx, CtxCtrl), 32'h0, '1, "CTRL after reset");
        reg_expect(ctx_reg(ctx, CtxDescBase), 32'h0, '1, "DESC_BASE after reset");
        reg_expect(ctx_reg(ctx, CtxDescHead), 32'h0, '1, "DESC_HEAD after reset");
        reg_expect(ctx_reg(ctx, CtxCplTail), 32'h0, '1, "CPL_TAIL after reset");
      end

      // a doorbell during the zeroization sweep is kept
      ctx_open(5, 8, 8);
      post(5, quick_desc(5, 32'hE500_0000 + round), slot);
      wait_cpl(5, cpl, 40000);
      expect_cpl(cpl, 5, 32'hE500_0000 + round, StDesc, 0, 0, "first job after reset");
      check_shell_traffic(mark, "after reset");
      if (key_valid) fail("key port valid after reset");
    end

    // a second reset during the zeroization that follows the first
    reset_len = 4;
    reset_at = cycle + 5;
    wait (rst_n == 1'b0);
    wait (rst_n == 1'b1);
    wait_cycles(3);
    reg_expect(RegStatus, 32'h8, 32'h8, "zeroizing after reset");
    reset_len = 4;
    reset_at = cycle + 2;
    wait (rst_n == 1'b0);
    wait (rst_n == 1'b1);
    ctx_open(6, 8, 8);
    post(6, quick_desc(6, 32'hE600_0000), slot);
    wait_cpl(6, cpl, 40000);
    expect_cpl(cpl, 6, 32'hE600_0000, StDesc, 0, 0, "job after a reset during zeroization");
    if (reset_count != 7) fail($sformatf("%0d resets seen, expected 7", reset_count));
  endtask
