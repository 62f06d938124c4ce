  // one 64 KB region of memory per context
  localparam longint unsigned MemBase = 64'h1000_0000;
  localparam longint unsigned RegionBytes = 64'h1_0000;
  localparam longint unsigned OffDesc = 64'h0000;
  localparam longint unsigned OffCpl = 64'h4000;
  localparam longint unsigned OffParam = 64'h5000;

  function automatic longint unsigned region(int unsigned ctx);
    return MemBase + RegionBytes * ctx;
  endfunction

  function automatic void fail(string what);
    tb_errors++;
    $error("%s: %s", test_name, what);
  endfunction

  task automatic finish_test();
    repeat (20) @(posedge clk);
    if (u_mem.errors != 0) fail($sformatf("memory model saw %0d protocol errors", u_mem.errors));
    if (u_entropy.errors != 0) fail($sformatf("entropy model saw %0d errors", u_entropy.errors));
    if (u_key.errors != 0) fail($sformatf("key sink saw %0d errors", u_key.errors));
    if (reset_port_errors != 0) fail($sformatf("%0d port errors around reset", reset_port_errors));
    if (tb_errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, tb_errors);
    $display("PASS %s (%0d cycles)", test_name, cycle);
    $finish;
  endtask

  // register access through the AXI4-Lite driver
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    u_axil.write32(addr, data, resp);
    if (!u_axil.aborted && resp !== RespOkay)
      fail($sformatf("write of 0x%08h to 0x%03h answered %b", data, addr, resp));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_axil.read32(addr, data, resp);
    if (!u_axil.aborted && resp !== RespOkay)
      fail($sformatf("read of 0x%03h answered %b", addr, resp));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr,
                     data, expected, mask));
  endtask

  task automatic reg_poll(input logic [11:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input int unsigned budget, input string what);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    forever begin
      reg_read(addr, data);
      if ((data & mask) === value) return;
      if (cycle - start > budget) begin
        fail($sformatf("%s: 0x%03h still reads 0x%08h after %0d cycles", what, addr, data,
                       budget));
        return;
      end
      repeat (8) @(posedge clk);
    end
  endtask

  // firmware copy of the ring registers
  longint unsigned fw_desc_base[NumCtx];
  longint unsigned fw_cpl_base[NumCtx];
  int unsigned fw_desc_size[NumCtx];
  int unsigned fw_cpl_size[NumCtx];
  int unsigned fw_desc_tail[NumCtx];
  int unsigned fw_cpl_head[NumCtx];

  task automatic ctx_open(input int unsigned ctx, input int unsigned size);
    logic [31:0] data;
    fw_desc_base[ctx] = region(ctx) + OffDesc;
    fw_cpl_base[ctx] = region(ctx) + OffCpl;
    fw_desc_size[ctx] = size;
    fw_cpl_size[ctx] = size;
    reg_write(ctx_reg(ctx, CtxDescBase), 32'(fw_desc_base[ctx]));
    reg_write(ctx_reg(ctx, CtxDescSize), size);
    reg_write(ctx_reg(ctx, CtxCplBase), 32'(fw_cpl_base[ctx]));
    reg_write(ctx_reg(ctx, CtxCplSize), size);
    reg_write(ctx_reg(ctx, CtxWinBase), 32'(region(ctx)));
    reg_write(ctx_reg(ctx, CtxWinEnd), 32'(region(ctx) + RegionBytes));
    reg_read(ctx_reg(ctx, CtxDescHead), data);
    fw_desc_tail[ctx] = data[15:0];
    reg_write(ctx_reg(ctx, CtxDescTail), fw_desc_tail[ctx]);
    reg_read(ctx_reg(ctx, CtxCplTail), data);
    fw_cpl_head[ctx] = data[15:0];
    reg_write(ctx_reg(ctx, CtxCplHead), fw_cpl_head[ctx]);
    reg_write(ctx_reg(ctx, CtxCtrl), 32'h1);
  endtask

  task automatic doorbell(input int unsigned ctx);
    reg_write(ctx_reg(ctx, CtxDescTail), fw_desc_tail[ctx]);
  endtask

  task automatic post(input int unsigned ctx, input dpk_tb_block_t desc, output int unsigned slot,
                      input bit ring);
    slot = fw_desc_tail[ctx];
    u_mem.store.write_block(fw_desc_base[ctx] + 128 * slot, desc);
    fw_desc_tail[ctx] = (slot + 1) % fw_desc_size[ctx];
    if (ring) doorbell(ctx);
  endtask

  // next completion record of a context, read once CPL_TAIL has moved
  task automatic wait_cpl(input int unsigned ctx, output dpk_tb_cpl_t cpl,
                          input int unsigned budget);
    logic [31:0] data;
    longint unsigned start;
    longint unsigned addr;
    start = cycle;
    cpl = cpl_decode('1, '1);
    forever begin
      reg_read(ctx_reg(ctx, CtxCplTail), data);
      if (data[15:0] != 16'(fw_cpl_head[ctx])) break;
      if (cycle - start > budget) begin
        fail($sformatf("context %0d wrote no completion within %0d cycles", ctx, budget));
        return;
      end
      repeat (8) @(posedge clk);
    end
    addr = fw_cpl_base[ctx] + 16 * fw_cpl_head[ctx];
    if (!u_mem.store.written(addr)) fail($sformatf("record slot 0x%08h never written", addr));
    cpl = cpl_decode(u_mem.store.read64(addr), u_mem.store.read64(addr + 8));
    fw_cpl_head[ctx] = (fw_cpl_head[ctx] + 1) % fw_cpl_size[ctx];
    reg_write(ctx_reg(ctx, CtxCplHead), fw_cpl_head[ctx]);
  endtask

  task automatic expect_cpl(input dpk_tb_cpl_t cpl, input int unsigned ctx, input int unsigned tag,
                            input int unsigned status, input int unsigned opcode,
                            input int unsigned desc_index, input string what);
    if (cpl.status != status)
      fail($sformatf("%s: status %s, expected %s", what, status_name(cpl.status),
                     status_name(status)));
    if (cpl.tag != tag) fail($sformatf("%s: tag 0x%08h, expected 0x%08h", what, cpl.tag, tag));
    if (cpl.opcode != opcode)
      fail($sformatf("%s: opcode %0d, expected %0d", what, cpl.opcode, opcode));
    if (cpl.ctx != ctx) fail($sformatf("%s: context %0d, expected %0d", what, cpl.ctx, ctx));
    if (cpl.desc_index != desc_index)
      fail($sformatf("%s: descriptor index %0d, expected %0d", what, cpl.desc_index, desc_index));
    if (cpl.w0[63:52] != '0 || cpl.w1[63:48] != '0)
      fail($sformatf("%s: reserved record bits set (0x%016h 0x%016h)", what, cpl.w0, cpl.w1));
    if (cpl.cycles == 0) fail($sformatf("%s: cycle count zero", what));
  endtask

  task automatic expect_quiet(input int unsigned ctx, input int unsigned cycles, input string what);
    logic [31:0] data;
    repeat (cycles) @(posedge clk);
    reg_read(ctx_reg(ctx, CtxCplTail), data);
    if (data[15:0] != 16'(fw_cpl_head[ctx]))
      fail($sformatf("%s: context %0d wrote a completion", what, ctx));
  endtask

  // parameter block from a case file, decoded and encoded again as a check
  task automatic load_param(input string file, output dpk_tb_param_t p,
                            output dpk_tb_block_t block);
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
    for (int i = 0; i < 8; i++) p.gen_poly[64*i+:64] = words[4+i];
    for (int i = 0; i < 4; i++) p.layout[i] = words[12+i];
    if (param_block(p) != block) fail({file, " holds bits outside the parameter fields"});
  endtask
