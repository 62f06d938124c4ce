  typedef struct {
    logic [5:0] offset;
    logic [31:0] mask;
  } rw_field_t;

  task automatic test_regs();
    logic [31:0] data;
    logic [1:0] resp;
    rw_field_t fields[$];
    logic [11:0] unmapped[$];

    // global reset values
    reg_poll(RegStatus, 32'h8, 32'h0, 20000, "zeroization after reset");
    reg_expect(RegId, BlockId, '1, "ID");
    reg_expect(RegVersion, BlockVersion, '1, "VERSION");
    reg_expect(RegStatus, 32'h0, 32'h0000_0F0F, "STATUS");
    reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS");
    reg_expect(RegEntropyCutoff, 32'd16, '1, "ENTROPY_CUTOFF");
    reg_expect(RegReseedLimit, ResetReseedLimit, '1, "RESEED_LIMIT");

    // context reset values
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      // an empty completion ring reads as full
      for (int unsigned offset = 0; offset <= CtxIrq; offset += 4)
        reg_expect(ctx_reg(ctx, 6'(offset)), (offset == CtxStatus) ? 32'h4 : 32'h0, '1,
                   $sformatf("context %0d reset value", ctx));
    end

    // read-only registers ignore writes with OKAY
    for (int unsigned order = 0; order < 3; order++) begin
      u_axil.order = order;
      reg_write(RegId, 32'h1234_5678);
      reg_write(RegVersion, 32'hFFFF_FFFF);
      reg_write(RegStatus, 32'hFFFF_FFFF);
      reg_write(RegIrqStatus, 32'hFFFF_FFFF);
      reg_expect(RegId, BlockId, '1, "ID after write");
      reg_expect(RegVersion, BlockVersion, '1, "VERSION after write");
      reg_expect(RegStatus, 32'h0, 32'h0000_000F, "STATUS after write");
      reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after write");
    end

    // global read-write fields, every address and data ordering
    for (int unsigned order = 0; order < 4; order++) begin
      u_axil.order = order;
      u_axil.ready_pct = (order == 3) ? 50 : 100;
      data = $urandom;
      reg_write(RegEntropyCutoff, data);
      reg_expect(RegEntropyCutoff, {24'd0, data[7:0]}, '1, "ENTROPY_CUTOFF");
      data = $urandom;
      reg_write(RegReseedLimit, data);
      reg_expect(RegReseedLimit, {16'd0, data[15:0]}, '1, "RESEED_LIMIT");
    end
    reg_write(RegEntropyCutoff, 32'd16);
    reg_write(RegReseedLimit, ResetReseedLimit);
    u_axil.order = 3;

    // context read-write fields, distinct values per context
    fields.push_back('{CtxDescBase, 32'hFFFF_FF80});
    fields.push_back('{CtxDescSize, 32'h0000_FFFF});
    fields.push_back('{CtxCplBase, 32'hFFFF_FFF0});
    fields.push_back('{CtxCplSize, 32'h0000_FFFF});
    fields.push_back('{CtxCplHead, 32'h0000_FFFF});
    fields.push_back('{CtxWinBase, 32'hFFFF_FFF8});
    fields.push_back('{CtxWinEnd, 32'hFFFF_FFF8});
    begin
      logic [31:0] values[NumCtx][$];
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        foreach (fields[i]) begin
          data = $urandom;
          values[ctx].push_back(data);
          reg_write(ctx_reg(ctx, fields[i].offset), data);
        end
      end
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        foreach (fields[i])
          reg_expect(ctx_reg(ctx, fields[i].offset), values[ctx][i] & fields[i].mask, '1,
                     $sformatf("context %0d field 0x%02h", ctx, fields[i].offset));
      end
    end

    // doorbell with a ring that cannot be used: pending shows, nothing runs
    reg_write(ctx_reg(4, CtxDescSize), 32'd1);
    reg_write(ctx_reg(4, CtxDescTail), 32'hFFFF_0005);
    reg_expect(ctx_reg(4, CtxDescTail), 32'h5, '1, "DESC_TAIL");
    reg_write(ctx_reg(4, CtxCtrl), 32'h5);
    reg_expect(ctx_reg(4, CtxCtrl), 32'h5, '1, "CTRL enable and irq enable");
    reg_expect(ctx_reg(4, CtxStatus), 32'h2, 32'h3, "STATUS pending, not running");
    reg_write(ctx_reg(4, CtxDescHead), 32'h7);
    reg_write(ctx_reg(4, CtxCplTail), 32'h7);
    reg_write(ctx_reg(4, CtxStatus), 32'hFFFF_FFFF);
    reg_expect(ctx_reg(4, CtxDescHead), 32'h0, '1, "DESC_HEAD after write");
    reg_expect(ctx_reg(4, CtxCplTail), 32'h0, '1, "CPL_TAIL after write");
    reg_write(ctx_reg(4, CtxIrq), 32'h3);
    reg_expect(ctx_reg(4, CtxIrq), 32'h0, '1, "IRQ with nothing pending");
    reg_write(ctx_reg(4, CtxCtrl), 32'h0);
    reg_write(ctx_reg(4, CtxDescTail), 32'h0);
    if (irq !== 1'b0) fail("irq_o high with no completion and no alarm");

    // byte strobes
    reg_write(ctx_reg(3, CtxWinBase), 32'h0000_0000);
    reg_write(ctx_reg(3, CtxWinBase), 32'hAABB_CCDD, 4'b0100);
    reg_expect(ctx_reg(3, CtxWinBase), 32'h00BB_0000, '1, "WIN_BASE after byte 2 write");
    reg_write(ctx_reg(3, CtxWinBase), 32'h1122_33FF, 4'b1001);
    reg_expect(ctx_reg(3, CtxWinBase), 32'h11BB_00F8, '1, "WIN_BASE after bytes 0 and 3");
    reg_write(ctx_reg(3, CtxWinBase), 32'h0000_0000, 4'b0000);
    reg_expect(ctx_reg(3, CtxWinBase), 32'h11BB_00F8, '1, "WIN_BASE after empty strobe");
    reg_write(RegEntropyCutoff, 32'h0000_2200, 4'b0010);
    reg_expect(RegEntropyCutoff, 32'd16, '1, "ENTROPY_CUTOFF after upper byte write");
    reg_write(RegReseedLimit, 32'h0000_0700, 4'b0010);
    reg_expect(RegReseedLimit, 32'h0000_0700, '1, "RESEED_LIMIT after byte 1 write");
    reg_write(RegReseedLimit, ResetReseedLimit);

    // address bits 1:0 are ignored
    reg_expect(RegId | 12'h3, BlockId, '1, "ID at byte offset 3");
    reg_write(RegReseedLimit | 12'h2, 32'h0000_0123);
    reg_expect(RegReseedLimit, 32'h0000_0123, '1, "RESEED_LIMIT written at byte offset 2");
    reg_write(RegReseedLimit, ResetReseedLimit);

    // unmapped addresses answer SLVERR and read as zero
    unmapped = '{12'h01C, 12'h020, 12'h0FC, 12'h134, 12'h138, 12'h13C, 12'h4F4, 12'h500,
                 12'h800, 12'hFFC};
    foreach (unmapped[i]) begin
      u_axil.read32(unmapped[i], data, resp);
      if (resp !== RespSlvErr || data !== 32'h0)
        fail($sformatf("read of unmapped 0x%03h gave %b data 0x%08h", unmapped[i], resp, data));
      u_axil.write32(unmapped[i], 32'hFFFF_FFFF, resp);
      if (resp !== RespSlvErr)
        fail($sformatf("write to unmapped 0x%03h gave %b", unmapped[i], resp));
    end
    reg_expect(RegEntropyCutoff, 32'd16, '1, "ENTROPY_CUTOFF after unmapped writes");
    reg_expect(RegReseedLimit, ResetReseedLimit, '1, "RESEED_LIMIT after unmapped writes");

    // nothing touched memory
    if (u_mem.store.bursts.size() != 0) fail("register accesses caused memory traffic");
  endtask
