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
    reg_expect(RegVersion, ReleaseVersion, '1, "VERSION");
    reg_expect(RegStatus, 32'h0, 32'h0000_0F0F, "STATUS");
    reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS");
    reg_expect(RegEntropyCutoff, 32'd16, '1, "ENTROPY_CUTOFF");
    reg_expect(RegReseedLimit, ResetReseedLimit, '1, "RESEED_LIMIT");
    reg_expect(KaCtrlAddr, 32'h0, '1, "KA_CTRL");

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
      reg_expect(RegVersion, ReleaseVersion, '1, "VERSION after write");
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
      // LOCK stays clear here, it is tried at the end
      data = $urandom & 32'h7FFF_FFFF;
      reg_write(KaCtrlAddr, data);
      reg_expect(KaCtrlAddr, data & KaCtrlMask, '1, "KA_CTRL");
    end
    reg_write(KaCtrlAddr, 32'h0);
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
    reg_write(KaCtrlAddr, 32'h7FFF_A5C3, 4'b0001);
    reg_expect(KaCtrlAddr, 32'h0000_00C3, '1, "KA_CTRL after byte 0 write");
    reg_write(KaCtrlAddr, 32'h7FFF_5A3C, 4'b0110);
    reg_expect(KaCtrlAddr, 32'h0000_5AC3, '1, "KA_CTRL after bytes 1 and 2");
    reg_write(KaCtrlAddr, 32'h0000_0000, 4'b0011);

    // address bits 1:0 are ignored
    reg_expect(RegId | 12'h3, BlockId, '1, "ID at byte offset 3");
    reg_write(RegReseedLimit | 12'h2, 32'h0000_0123);
    reg_expect(RegReseedLimit, 32'h0000_0123, '1, "RESEED_LIMIT written at byte offset 2");
    reg_write(RegReseedLimit, ResetReseedLimit);

    // unmapped addresses answer SLVERR and read as zero
    unmapped = '{12'h020, 12'h024, 12'h0FC, 12'h134, 12'h138, 12'h13C, 12'h4F4, 12'h500,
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
    reg_expect(KaCtrlAddr, 32'h0, '1, "KA_CTRL after unmapped writes");
    reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after unmapped writes");

    // nothing touched memory
    if (u_mem.store.bursts.size() != 0) fail("register accesses caused memory traffic");

    // KA_CTRL: LOCK alone by its byte, then with ENABLE in one write, each freezing the register
    // until a reset
    ka_lock_round(32'h8000_0000, 4'b1000, 32'h0000_3C81, 32'h8000_3C81);
    ka_lock_round(32'h8000_A55A, 4'b1111, 32'h0000_0000, 32'h8000_A55A);
  endtask

  task automatic ka_lock_round(input logic [31:0] lock_data, input logic [3:0] lock_strb,
                               input logic [31:0] start_value, input logic [31:0] frozen);
    logic [1:0] resp;
    reg_write(KaCtrlAddr, start_value);
    reg_write(KaCtrlAddr, lock_data, lock_strb);
    reg_expect(KaCtrlAddr, frozen, '1, "KA_CTRL with LOCK set");
    for (int unsigned order = 0; order < 3; order++) begin
      u_axil.order = order;
      reg_write(KaCtrlAddr, 32'h0000_0000);
      reg_write(KaCtrlAddr, 32'hFFFF_FFFF, 4'b0011);
      reg_write(KaCtrlAddr, ~frozen, 4'b1000);
      u_axil.write32(KaCtrlAddr | 12'h2, 32'h0000_0001, resp);
      if (resp !== RespOkay) fail($sformatf("write to KA_CTRL under LOCK answered %b", resp));
      reg_expect(KaCtrlAddr, frozen, '1, "KA_CTRL after writes under LOCK");
    end
    u_axil.order = 3;

    // reset unlocks it
    reset_len = 4;
    reset_at = cycle + 5;
    wait (rst_n == 1'b0);
    wait (rst_n == 1'b1);
    reg_poll(RegStatus, 32'h8, 32'h0, 20000, "zeroization after the reset");
    reg_expect(KaCtrlAddr, 32'h0, '1, "KA_CTRL after reset");
    reg_write(KaCtrlAddr, 32'h0000_0101);
    reg_expect(KaCtrlAddr, 32'h0000_0101, '1, "KA_CTRL written after reset");
    reg_write(KaCtrlAddr, 32'h0);
  endtask
