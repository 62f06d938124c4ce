  // descriptor and completion rings filled and wrapped several times
  task automatic test_rings();
    int unsigned ctx;
    int unsigned tag;
    int unsigned expected_slot;
    logic [31:0] data;
    cycle_budget = 400000;
    ctx = 6;
    ctx_open(ctx, 4, 3);
    u_mem.cfg.backpressure(70);
    tag = 32'h7000_0000;
    expected_slot = 0;

    // three descriptors fill a ring of four, the completion ring holds two
    for (int unsigned round = 0; round < 5; round++) begin
      int unsigned slots[3];
      for (int unsigned j = 0; j < 3; j++) post(ctx, quick_desc(ctx, tag + j), slots[j], j == 2);
      for (int unsigned j = 0; j < 3; j++) begin
        dpk_tb_cpl_t cpl;
        if (slots[j] != expected_slot) fail("firmware slot bookkeeping");
        wait_cpl(ctx, cpl);
        expect_cpl(cpl, ctx, tag + j, StDesc, 0, expected_slot,
                   $sformatf("round %0d job %0d", round, j));
        expected_slot = (expected_slot + 1) % 4;
      end
      tag += 16;
      reg_expect(ctx_reg(ctx, CtxDescHead), fw_desc_tail[ctx], '1, "DESC_HEAD after the round");
      reg_expect(ctx_reg(ctx, CtxCplTail), fw_cpl_head[ctx], '1, "CPL_TAIL after the round");
    end
    reg_read(ctx_reg(ctx, CtxStatus), data);
    if (data[2:0] != 3'b000) fail($sformatf("context STATUS 0x%08h with both rings drained", data));
    check_shell_traffic(0, "ring wrap");

    // a ring of one entry is never used
    ctx_open(12, 1, 8);
    fw_desc_tail[12] = 1;
    u_mem.store.write_block(fw_desc_base[12], quick_desc(12, 32'h7100_0000));
    reg_write(ctx_reg(12, CtxDescTail), 32'h1);
    ctx_open(13, 8, 1);
    post(13, quick_desc(13, 32'h7200_0000), expected_slot);
    expect_quiet(12, 500, "descriptor ring of one entry");
    expect_quiet(13, 10, "completion ring of one entry");
    reg_expect(ctx_reg(12, CtxDescHead), 32'h0, '1, "head of a ring of one entry");
    reg_expect(ctx_reg(13, CtxDescHead), 32'h0, '1, "head with a completion ring of one entry");
  endtask

  // a full completion ring skips its context, the others go on, nothing is lost
  task automatic test_cpl_full();
    int unsigned slot;
    int unsigned mark;
    dpk_tb_cpl_t cpl;
    logic [31:0] data;
    cycle_budget = 300000;
    ctx_open(10, 8, 2);
    ctx_open(11, 8, 8);
    mark = bus_mark();
    for (int unsigned j = 0; j < 3; j++) begin
      post(10, quick_desc(10, 32'hA000_0000 + j), slot);
      post(11, quick_desc(11, 32'hB000_0000 + j), slot);
    end

    // context 10 stops after one record while context 11 runs all three
    for (int unsigned j = 0; j < 3; j++) begin
      wait_cpl(11, cpl);
      expect_cpl(cpl, 11, 32'hB000_0000 + j, StDesc, 0, j, $sformatf("context 11 job %0d", j));
    end
    wait_cycles(200);
    reg_expect(ctx_reg(10, CtxCplTail), 32'h1, '1, "context 10 records");
    reg_expect(ctx_reg(10, CtxDescHead), 32'h1, '1, "context 10 fetches");
    reg_expect(ctx_reg(10, CtxStatus), 32'h6, 32'h7, "context 10 pending with a full ring");

    // each freed record lets one more job through
    for (int unsigned j = 0; j < 3; j++) begin
      wait_cpl(10, cpl);
      expect_cpl(cpl, 10, 32'hA000_0000 + j, StDesc, 0, j, $sformatf("context 10 job %0d", j));
      if (j < 2) begin
        wait_cycles(200);
        reg_expect(ctx_reg(10, CtxDescHead), j + 2, '1, "context 10 head after a freed record");
      end
    end
    reg_read(ctx_reg(10, CtxStatus), data);
    if (data[1]) fail("context 10 still pending");
    expect_quiet(10, 200, "context 10 drained");
    check_shell_traffic(mark, "completion ring full");
  endtask
