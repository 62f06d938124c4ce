  // memory layout, one 64 KB region per context
  localparam longint unsigned MemBase = 64'h1000_0000;
  localparam longint unsigned RegionBytes = 64'h1_0000;
  localparam longint unsigned OffDesc = 64'h0000;
  localparam longint unsigned OffDescEnd = 64'h2000;
  localparam longint unsigned OffCpl = 64'h4000;
  localparam longint unsigned OffCplEnd = 64'h5000;
  localparam longint unsigned OffParam = 64'h5000;
  localparam longint unsigned OffParamEnd = 64'h6000;
  localparam longint unsigned OffEk = 64'h6000;
  localparam longint unsigned OffDk0 = 64'h7000;
  localparam longint unsigned OffDk1 = 64'h7100;
  localparam longint unsigned OffCt = 64'h8000;
  localparam longint unsigned OffKey0 = 64'hA000;
  localparam longint unsigned OffKey1 = 64'hA100;

  // one process runs the RAM scan so that the scan code exists once
  bit zeroize_on_cpl = 1'b1;
  int unsigned zeroize_request = 0;
  int unsigned zeroize_done = 0;
  string zeroize_what;

  function automatic longint unsigned region(int unsigned ctx);
    return MemBase + RegionBytes * ctx;
  endfunction

  function automatic void fail(string what);
    tb_errors++;
    $error("%s: %s", test_name, what);
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic finish_test();
    wait_cycles(20);
    if ($test$plusargs("bus_log")) begin
      foreach (u_mem.store.bursts[i])
        $display("bus: cycle %0d %s id %0d 0x%08h %0d beats resp %b", u_mem.store.bursts[i].cycle,
                 u_mem.store.bursts[i].write ? "write" : "read", u_mem.store.bursts[i].id,
                 u_mem.store.bursts[i].addr, u_mem.store.bursts[i].beats,
                 u_mem.store.bursts[i].resp);
      foreach (u_mem.store.wbeats[i])
        $display("bus: cycle %0d beat 0x%08h data 0x%016h strb 0x%02h", u_mem.store.wbeats[i].cycle,
                 u_mem.store.wbeats[i].addr, u_mem.store.wbeats[i].data, u_mem.store.wbeats[i].strb);
    end
    if (u_mem.errors != 0) fail($sformatf("memory model saw %0d protocol errors", u_mem.errors));
    if (u_entropy.errors != 0) fail("entropy model errors");
    if (u_key.errors != 0) fail("key port errors");
    if (u_axil.errors != 0) fail($sformatf("%0d register access errors", u_axil.errors));
    if (reset_port_errors != 0) fail("ports active while in reset");
    if (tb_errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, tb_errors);
    $display("PASS %s (%0d cycles, %0d records checked)", test_name, cycle, jobs_checked);
    $finish;
  endtask

  // firmware view of KA_CTRL, which only a reset unlocks
  logic [31:0] fw_ka_ctrl = '0;

  always @(negedge rst_n) fw_ka_ctrl = '0;

  function automatic bit ka_enabled(input int unsigned ctx);
    return fw_ka_ctrl[ctx];
  endfunction

  // register access, KA_CTRL writes also kept in the firmware view
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic [1:0] resp;
    u_axil.access(1'b1, addr, data, strb, 1'b0, 1'b1, 1'b0, '0, "", unused, resp);
    if (addr[11:2] == KaCtrlAddr[11:2] && !fw_ka_ctrl[KaCtrlLockBit])
      for (int b = 0; b < 4; b++)
        if (strb[b]) fw_ka_ctrl[8*b+:8] = data[8*b+:8] & KaCtrlMask[8*b+:8];
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_axil.access(1'b0, addr, '0, '0, 1'b0, 1'b1, 1'b0, '0, "", data, resp);
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    logic [1:0] resp;
    u_axil.access(1'b0, addr, expected, '0, 1'b0, 1'b1, 1'b1, mask, what, data, resp);
  endtask

  // poll until (register & mask) == value
  task automatic reg_poll(input logic [11:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input int unsigned budget, input string what);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    forever begin
      reg_read(addr, data);
      if ((data & mask) === value) return;
      if (cycle - start > budget) begin
        fail($sformatf("%s: register 0x%03h stuck at 0x%08h", what, addr, data));
        return;
      end
      wait_cycles(8);
    end
  endtask

  // firmware view of every context
  longint unsigned fw_desc_base[NumCtx];
  longint unsigned fw_cpl_base[NumCtx];
  int unsigned fw_desc_size[NumCtx];
  int unsigned fw_cpl_size[NumCtx];
  int unsigned fw_desc_tail[NumCtx];
  int unsigned fw_cpl_head[NumCtx];

  task automatic ctx_open(input int unsigned ctx, input int unsigned desc_size = 16,
                          input int unsigned cpl_size = 16, input bit enable = 1'b1,
                          input bit irq_en = 1'b0);
    logic [31:0] data;
    fw_desc_base[ctx] = region(ctx) + OffDesc;
    fw_cpl_base[ctx] = region(ctx) + OffCpl;
    fw_desc_size[ctx] = desc_size;
    fw_cpl_size[ctx] = cpl_size;
    reg_write(ctx_reg(ctx, CtxDescBase), 32'(fw_desc_base[ctx]));
    reg_write(ctx_reg(ctx, CtxDescSize), desc_size);
    reg_write(ctx_reg(ctx, CtxCplBase), 32'(fw_cpl_base[ctx]));
    reg_write(ctx_reg(ctx, CtxCplSize), cpl_size);
    reg_write(ctx_reg(ctx, CtxWinBase), 32'(region(ctx)));
    reg_write(ctx_reg(ctx, CtxWinEnd), 32'(region(ctx) + RegionBytes));
    reg_read(ctx_reg(ctx, CtxDescHead), data);
    fw_desc_tail[ctx] = data[15:0];
    reg_write(ctx_reg(ctx, CtxDescTail), fw_desc_tail[ctx]);
    reg_read(ctx_reg(ctx, CtxCplTail), data);
    fw_cpl_head[ctx] = data[15:0];
    reg_write(ctx_reg(ctx, CtxCplHead), fw_cpl_head[ctx]);
    reg_write(ctx_reg(ctx, CtxCtrl), {29'd0, irq_en, 1'b0, enable});
  endtask

  // write descriptors into the ring, then ring the doorbell once
  task automatic post(input int unsigned ctx, input dpk_tb_block_t desc, output int unsigned slot,
                      input bit doorbell = 1'b1);
    slot = fw_desc_tail[ctx];
    u_mem.store.write_block(fw_desc_base[ctx] + 128 * slot, desc);
    fw_desc_tail[ctx] = (fw_desc_tail[ctx] + 1) % fw_desc_size[ctx];
    if (doorbell) reg_write(ctx_reg(ctx, CtxDescTail), fw_desc_tail[ctx]);
  endtask

  task automatic doorbell(input int unsigned ctx);
    reg_write(ctx_reg(ctx, CtxDescTail), fw_desc_tail[ctx]);
  endtask

  // take the next completion record of a context
  task automatic wait_cpl(input int unsigned ctx, output dpk_tb_cpl_t cpl,
                          input int unsigned budget = 20000, input bit advance = 1'b1);
    logic [31:0] data;
    longint unsigned start;
    longint unsigned addr;
    start = cycle;
    cpl = cpl_decode(64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF);
    forever begin
      reg_read(ctx_reg(ctx, CtxCplTail), data);
      if (data[15:0] != 16'(fw_cpl_head[ctx])) break;
      if (cycle - start > budget) begin
        fail($sformatf("context %0d wrote no completion within %0d cycles", ctx, budget));
        return;
      end
      wait_cycles(8);
    end
    addr = fw_cpl_base[ctx] + 16 * fw_cpl_head[ctx];
    if (!u_mem.store.written(addr)) fail($sformatf("completion slot 0x%08h never written", addr));
    cpl = cpl_decode(u_mem.store.read64(addr), u_mem.store.read64(addr + 8));
    if (zeroize_on_cpl) begin
      zeroize_what = $sformatf("record of context %0d slot %0d", ctx, fw_cpl_head[ctx]);
      zeroize_request++;
      wait (zeroize_done == zeroize_request);
    end
    if (advance) begin
      fw_cpl_head[ctx] = (fw_cpl_head[ctx] + 1) % fw_cpl_size[ctx];
      reg_write(ctx_reg(ctx, CtxCplHead), fw_cpl_head[ctx]);
    end
  endtask

  // no completion and no ring movement for a while
  task automatic expect_quiet(input int unsigned ctx, input int unsigned cycles, input string what);
    logic [31:0] data;
    wait_cycles(cycles);
    reg_read(ctx_reg(ctx, CtxCplTail), data);
    if (data[15:0] != 16'(fw_cpl_head[ctx]))
      fail($sformatf("%s: context %0d wrote a completion", what, ctx));
  endtask

  // every burst since mark must be a ring access or a parameter block fetch
  function automatic void check_shell_traffic(int unsigned mark, string what);
    for (int unsigned i = mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      longint unsigned offset;
      bit ok;
      b = u_mem.store.bursts[i];
      ok = 1'b0;
      // descriptors in one 16-beat burst, records in one 2-beat burst, all with ID 0
      if (b.addr >= MemBase && b.addr < MemBase + NumCtx * RegionBytes && b.id == 0) begin
        offset = (b.addr - MemBase) % RegionBytes;
        if (!b.write && offset + 8 * b.beats <= OffDescEnd && b.beats == 16 && offset % 128 == 0)
          ok = 1'b1;
        if (!b.write && offset >= OffParam && offset + 8 * b.beats <= OffParamEnd) ok = 1'b1;
        if (b.write && offset >= OffCpl && offset + 8 * b.beats <= OffCplEnd && b.beats == 2
            && offset % 16 == 0)
          ok = 1'b1;
      end
      if (!ok)
        fail($sformatf("%s: %s burst of %0d beats at 0x%08h is not a ring or parameter access",
                       what, b.write ? "write" : "read", b.beats, b.addr));
    end
  endfunction

  function automatic int unsigned bus_mark();
    return u_mem.store.bursts.size();
  endfunction

  function automatic int unsigned bursts_touching(int unsigned mark, longint unsigned lo,
                                                  longint unsigned hi);
    int unsigned count;
    count = 0;
    for (int unsigned i = mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (b.addr < hi && b.addr + 8 * b.beats > lo) count++;
    end
    return count;
  endfunction

  // parameter sets read from the case files
  dpk_tb_param_t param_hqc1;
  dpk_tb_param_t param_small;

  task automatic load_param(input string file, output dpk_tb_param_t p, output dpk_tb_block_t block);
    logic [63:0] words[16];
    foreach (words[i]) words[i] = 'x;
    $readmemh({case_dir, "/", file}, words);
    foreach (words[i]) begin
      if ($isunknown(words[i])) $fatal(1, "case file %s/%s missing or short", case_dir, file);
      block[i] = words[i];
    end
    p.n = words[0][15:0];
    p.omega = words[0][23:16];
    p.omega_r = words[0][31:24];
    p.l = words[0][47:32];
    p.n_mu = words[1][23:0];
    p.threshold = words[1][55:32];
    p.n1 = words[2][7:0];
    p.k = words[2][15:8];
    p.delta = words[2][23:16];
    p.rm_dup = words[2][31:24];
    p.field_poly = words[2][39:32];
    p.dom_g = words[3][7:0];
    p.dom_h = words[3][15:8];
    p.dom_i = words[3][23:16];
    p.dom_j = words[3][31:24];
    p.dom_xof = words[3][39:32];
    p.sigma_bytes = words[2][45:40];
    {p.fwr_pad, p.fw_chunk, p.fw_be, p.ks_std} = words[2][51:48];
    p.hash_sha3 = words[3][44:40];
    p.hash_rate72 = words[3][52:48];
    for (int i = 0; i < 8; i++) p.gen_poly[64*i+:64] = words[4+i];
    for (int i = 0; i < 4; i++) p.layout[i] = words[12+i];
    if (param_block(p) != block) fail({"parameter block encoding disagrees with ", file});
  endtask

  task automatic load_cases();
    dpk_tb_block_t block;
    load_param("top_param_hqc1.hex", param_hqc1, block);
    if (param_hqc1.n != 17669 || param_hqc1.omega != 66 || param_hqc1.omega_r != 75
        || param_hqc1.l != 17664 || param_hqc1.n1 != 46 || param_hqc1.k != 16
        || param_hqc1.delta != 15 || param_hqc1.rm_dup != 3 || param_hqc1.field_poly != 'h1D
        || param_hqc1.n_mu != (1 << 24) / 17669 || param_hqc1.threshold != param_hqc1.n_mu * 17669)
      fail("top_param_hqc1.hex does not hold the expected parameter set");
    load_param("top_param_small.hex", param_small, block);
  endtask

  // descriptors with every buffer inside the context window
  function automatic dpk_tb_desc_t job_desc(int unsigned ctx, int unsigned opcode, int unsigned tag,
                                            int unsigned param_slot = 0);
    dpk_tb_desc_t d;
    longint unsigned base;
    base = region(ctx);
    d.opcode = opcode;
    d.flags = (opcode == OpKeygen) ? 0 : desc_flags(0, 1'b0, 1'b1, 1'b0);
    d.tag = tag;
    d.addr[0] = base + OffParam + 128 * param_slot;
    d.addr[1] = base + OffEk;
    d.addr[2] = (opcode == OpEncaps) ? 0 : base + OffDk0;
    d.addr[3] = (opcode == OpEncaps) ? 0 : base + OffDk1;
    d.addr[4] = (opcode == OpKeygen) ? 0 : base + OffCt;
    d.addr[5] = (opcode == OpKeygen) ? 0 : base + OffKey0;
    d.addr[6] = (opcode == OpKeygen) ? 0 : base + OffKey1;
    d.addr[7] = 0;
    return d;
  endfunction

  // a job that ends at the descriptor check, for tests of the shell
  function automatic dpk_tb_block_t quick_desc(int unsigned ctx, int unsigned tag);
    dpk_tb_desc_t d;
    d = job_desc(ctx, OpKeygen, tag);
    d.opcode = 0;
    return desc_block(d);
  endfunction

  task automatic put_param(input int unsigned ctx, input int unsigned slot, input dpk_tb_param_t p);
    u_mem.store.write_block(region(ctx) + OffParam + 128 * slot, param_block(p));
  endtask

  // secret RAMs read zero once a record is written, whatever its status
  task automatic check_zeroized(input string what);
`ifdef DPK_NETLIST
    fail($sformatf("%s: RAM contents are not visible in a netlist", what));
`else
    int unsigned words;
    words = 0;
    for (int a = 0; a < CoefDepth; a++) begin
      if (dut.u_coef0.g_sliced.g_slice[0].u_macro.mem[a] != '0) words++;
      if (dut.u_coef0.g_sliced.g_slice[1].u_macro.mem[a] != '0) words++;
      if (dut.u_coef1.g_sliced.g_slice[0].u_macro.mem[a] != '0) words++;
      if (dut.u_coef1.g_sliced.g_slice[1].u_macro.mem[a] != '0) words++;
    end
    for (int a = 0; a < AccDepth / 16; a++) begin
      if (dut.u_acc0.g_banked.g_bank[0].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[1].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[2].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[3].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[4].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[5].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[6].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[7].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[8].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[9].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[10].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[11].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[12].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[13].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[14].u_macro.mem[a] != '0) words++;
      if (dut.u_acc0.g_banked.g_bank[15].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[0].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[1].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[2].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[3].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[4].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[5].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[6].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[7].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[8].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[9].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[10].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[11].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[12].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[13].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[14].u_macro.mem[a] != '0) words++;
      if (dut.u_acc1.g_banked.g_bank[15].u_macro.mem[a] != '0) words++;
    end
    for (int a = 0; a < ScratchDepth; a++) begin
      if (dut.u_scratch0.g_flops.mem_q[a] != '0) words++;
      if (dut.u_scratch1.g_flops.mem_q[a] != '0) words++;
    end
    if (words != 0) fail($sformatf("%s: %0d secret RAM words not zeroized", what, words));
    if (dut.u_coef0.rdata_o != '0 || dut.u_coef1.rdata_o != '0 || dut.u_acc0.rd_data_o != '0
        || dut.u_acc1.rd_data_o != '0 || dut.u_scratch0.rdata_o != '0
        || dut.u_scratch1.rdata_o != '0)
      fail($sformatf("%s: secret RAM read data not zero", what));
`endif
  endtask

  initial begin
    forever begin
      wait (zeroize_request != zeroize_done);
      check_zeroized(zeroize_what);
      zeroize_done++;
    end
  end
