// register reset values, read before the sequencer finishes its first sweep
task automatic test_reset_values();
  logic [31:0] data;
  logic [ 1:0] resp;
  logic [11:0] unmapped[7] = '{12'h020, 12'h0FC, 12'h134, 12'h13C, 12'h4F4, 12'h500, 12'hFFC};

  check_reg(RegStatus, 32'h0000_0008);
  check_reg(RegId, 32'h4450_4B4D);
  check_reg(RegVersion, 32'h0001_0001);
  check_reg(RegKaCtrl, 32'h0);
  check_reg(RegAlarmClear, 32'h0);
  check_reg(RegIrqStatus, 32'h0);
  check_reg(RegEntropyCutoff, 32'd16);
  check_reg(RegReseedLimit, dpk_tb_pkg::ResetReseedLimit);
  expect_eq("prng settings after reset", 64'(prng_cfg),
            {40'b0, dpk_tb_pkg::ResetReseedLimit[15:0], 8'd16});
  expect_eq("irq after reset", 64'(irq), 64'd0);

  for (int c = 0; c < NumCtx; c++) begin
    for (int offset = 0; offset <= int'(CtxIrq); offset += 4) begin
      check_reg(ctx_reg(c, 6'(offset)), offset == int'(CtxStatus) ? 32'h4 : 32'h0);
    end
  end

  foreach (unmapped[i]) begin
    read_resp(unmapped[i], data, resp);
    expect_eq($sformatf("unmapped read %h", unmapped[i]), {30'b0, resp, data}, {30'b0, Slverr, 32'h0
              });
    write_reg(unmapped[i], 32'hFFFF_FFFF, 4'hF, Slverr);
  end
endtask

task automatic test_register_access();
  logic [1:0] resp;
  int c;
  c = 3;

  // field widths and alignment
  write_reg(ctx_reg(c, CtxDescBase), 32'hFFFF_FFFF);
  check_reg(ctx_reg(c, CtxDescBase), 32'hFFFF_FF80);
  write_reg(ctx_reg(c, CtxCplBase), 32'hFFFF_FFFF);
  check_reg(ctx_reg(c, CtxCplBase), 32'hFFFF_FFF0);
  write_reg(ctx_reg(c, CtxWinBase), 32'hFFFF_FFFF);
  check_reg(ctx_reg(c, CtxWinBase), 32'hFFFF_FFF8);
  write_reg(ctx_reg(c, CtxWinEnd), 32'hFFFF_FFFF);
  check_reg(ctx_reg(c, CtxWinEnd), 32'hFFFF_FFF8);
  write_reg(ctx_reg(c, CtxDescSize), 32'hFFFF_FFFF);
  check_reg(ctx_reg(c, CtxDescSize), 32'h0000_FFFF);
  write_reg(ctx_reg(c, CtxCplSize), 32'hFFFF_FFFF);
  check_reg(ctx_reg(c, CtxCplSize), 32'h0000_FFFF);
  write_reg(ctx_reg(c, CtxCplHead), 32'hFFFF_1234);
  check_reg(ctx_reg(c, CtxCplHead), 32'h0000_1234);

  // byte strobes
  write_reg(ctx_reg(c, CtxDescBase), 32'h1234_5680);
  write_reg(ctx_reg(c, CtxDescBase), 32'hAABB_CCDD, 4'b0100);
  check_reg(ctx_reg(c, CtxDescBase), 32'h12BB_5680);
  write_reg(ctx_reg(c, CtxDescBase), 32'hAABB_CCDD, 4'b0000);
  check_reg(ctx_reg(c, CtxDescBase), 32'h12BB_5680);
  write_reg(ctx_reg(c, CtxDescBase), 32'hAABB_CCDD, 4'b1001);
  check_reg(ctx_reg(c, CtxDescBase), 32'hAABB_5680);

  // every address and data order
  for (int order = 0; order < 3; order++) begin
    write_resp(ctx_reg(c, CtxWinBase), 32'h0000_1000 * 32'(order + 1), 4'hF, order, resp);
    expect_eq("ordered write response", 64'(resp), 64'(Okay));
    check_reg(ctx_reg(c, CtxWinBase), 32'h0000_1000 * 32'(order + 1));
  end

  // read-only registers ignore writes
  write_reg(RegId, 32'h0);
  write_reg(RegVersion, 32'h0);
  write_reg(RegStatus, 32'hFFFF_FFFF);
  write_reg(RegIrqStatus, 32'hFFFF_FFFF);
  write_reg(ctx_reg(c, CtxDescHead), 32'h55);
  write_reg(ctx_reg(c, CtxCplTail), 32'h55);
  write_reg(ctx_reg(c, CtxStatus), 32'hFFFF_FFFF);
  check_reg(RegId, 32'h4450_4B4D);
  check_reg(RegVersion, 32'h0001_0001);
  check_reg(ctx_reg(c, CtxDescHead), 32'h0);
  check_reg(ctx_reg(c, CtxCplTail), 32'h0);
  check_reg(ctx_reg(c, CtxStatus), 32'h0);

  // control bits, abort clears enable even when written with it
  write_reg(ctx_reg(c, CtxCtrl), 32'h0000_0005);
  check_reg(ctx_reg(c, CtxCtrl), 32'h0000_0005);
  write_reg(ctx_reg(c, CtxCtrl), 32'hFFFF_FFFF);
  check_reg(ctx_reg(c, CtxCtrl), 32'h0000_0004);
  write_reg(ctx_reg(c, CtxIrq), 32'h3);
  check_reg(ctx_reg(c, CtxIrq), 32'h0);

  // global settings, 0 and 1 of the cutoff act as 2
  write_reg(RegEntropyCutoff, 32'h0000_01FF);
  check_reg(RegEntropyCutoff, 32'h0000_00FF);
  write_reg(RegEntropyCutoff, 32'h0000_0001);
  check_reg(RegEntropyCutoff, 32'h0000_0001);
  write_reg(RegReseedLimit, 32'h0001_2345);
  check_reg(RegReseedLimit, 32'h0000_2345);
  write_reg(RegReseedLimit, 32'h0000_7777, 4'b0010);
  check_reg(RegReseedLimit, 32'h0000_7745);
  write_reg(RegReseedLimit, 32'h0000_8899, 4'b0001);
  check_reg(RegReseedLimit, 32'h0000_7799);
  expect_eq("prng settings before admission", 64'(prng_cfg),
            {40'b0, dpk_tb_pkg::ResetReseedLimit[15:0], 8'd16});

  // back to reset values
  for (int offset = 0; offset <= int'(CtxWinEnd); offset += 4) write_reg(ctx_reg(c, 6'(offset)), 0);
  write_reg(ctx_reg(c, CtxCtrl), 0);
endtask

task automatic check_start(input int index, input int c, input desc_t d, input param_t p,
                           input logic [7:0] flags);
  dpk_desc_t  got;
  dpk_param_t par;
  int unsigned m_want, tail_want, words_want;
  m_want = (p.n + 63) / 64;
  tail_want = p.n % 64;
  words_want = (p.l + 63) / 64;
  checks++;
  if (index >= u_seq.start_q.size()) begin
    errors++;
    $error("sequencer start %0d missing", index);
    return;
  end
  got = u_seq.start_q[index].desc;
  par = u_seq.start_q[index].param;
  expect_eq("start context", 64'(u_seq.start_q[index].ctx), 64'(c));
  expect_eq("start opcode", 64'(got.opcode), 64'(d.opcode));
  expect_eq("start flags", {
            58'b0, got.supplied, got.key_port, got.key_mem, got.hiding, got.lanes_log2},
            64'(flags & 8'h3F));
  expect_eq("start tag", 64'(got.tag), 64'(d.tag));
  expect_eq("start addresses 1", {got.param_addr, got.ek_addr}, {d.addr[1], d.addr[2]});
  expect_eq("start addresses 2", {got.dk0_addr, got.dk1_addr}, {d.addr[3], d.addr[4]});
  expect_eq("start addresses 3", {got.ct_addr, got.key0_addr}, {d.addr[5], d.addr[6]});
  expect_eq("start addresses 4", {got.key1_addr, got.supp_addr}, {d.addr[7], d.addr[8]});
  expect_eq("param n", 64'(par.n), 64'(p.n));
  expect_eq("param m", 64'(par.m), 64'(m_want));
  expect_eq("param n_tail", 64'(par.n_tail), 64'(tail_want));
  expect_eq("param weights", 64'({par.omega, par.omega_r}), 64'({8'(p.omega), 8'(p.omega_r)}));
  expect_eq("param l", 64'(par.l), 64'(p.l));
  expect_eq("param l_words", 64'(par.l_words), 64'(words_want));
  expect_eq("param barrett", 64'({par.n_mu, par.threshold}), 64'({24'(p.n_mu), 24'(p.threshold)}));
  expect_eq("param code", 64'({par.n1, par.k, 2'b0, par.delta, par.rm_dup, par.field_poly}), 64'({
            8'(p.n1), 8'(p.k), 8'(p.delta), 8'(p.dup), p.field_poly}));
  for (int j = 0; j < GenPolyBytes; j++)
    expect_eq("param generator", 64'(par.gen_poly[8*j+:8]), 64'(p.gen[j]));
  expect_eq("param domains", 64'({par.dom_g, par.dom_h, par.dom_i, par.dom_j, par.dom_xof}),
            64'h01_02_03_04_05);
  expect_eq("param lanes", 64'({par.hiding, par.lanes_log2}), 64'(flags & 8'h07));
  expect_eq("layout orders", 64'({par.layout.hash_h, par.layout.hash_g, par.layout.hash_j}), 64'({
            p.order_h, p.order_g, p.order_j}));
  expect_eq("layout domain positions", 64'({par.layout.dom_first_i, par.layout.dom_first_xof}),
            64'({p.dom_first_i, p.dom_first_xof}));
  expect_eq("layout lengths", 64'({par.layout.seed_bytes, par.layout.salt_bytes}), 64'({
            6'(p.seed_bytes), 5'(p.salt_bytes)}));
  expect_eq("layout sigma length", 64'(par.layout.sigma_bytes),
            64'(p.sigma_bytes == 0 ? p.seed_bytes : p.sigma_bytes));
  expect_eq("param hashes", 64'({par.conf.hash_sha3, par.conf.hash_rate72}), 64'({
            p.hash_sha3, p.hash_rate72}));
  expect_eq("param samplers", 64'({
            par.conf.ks_std, par.conf.fw_be, par.conf.fw_chunk, par.conf.fwr_pad}), 64'({
            p.ks_std, p.fw_be, p.fw_chunk, p.fwr_pad}));
  expect_eq("layout ek", 64'({par.layout.off_seed_ek, par.layout.off_s, par.layout.ek_bytes}), 64'({
            16'(p.off_seed_ek), 16'(p.off_s), 16'(p.ek_bytes)}));
  expect_eq(
      "layout dk", 64'({
      par.layout.off_seed_dk, par.layout.off_sigma, par.layout.off_seed_kem, par.layout.dk_bytes}),
      64'({16'(p.off_seed_dk), 16'(p.off_sigma), 16'(p.off_seed_kem), 16'(p.dk_bytes)}));
  expect_eq("layout ct", 64'({
            par.layout.off_u, par.layout.off_v, par.layout.off_salt, par.layout.ct_bytes}), 64'({
            16'(p.off_u), 16'(p.off_v), 16'(p.off_salt), 16'(p.ct_bytes)}));
endtask

// jobs that pass admission, and statuses returned by the sequencer
task automatic test_good_jobs();
  int c;
  desc_t d;
  param_t p;
  logic [7:0] flags[3] = '{8'h02, 8'h0C, 8'h11};
  logic [7:0] opcodes[3] = '{OpKeygen, OpEncaps, OpDecaps};
  dpk_status_e results[2] = '{StEntropy, StBus};
  int first;
  c = 0;

  write_reg(RegReseedLimit, 32'd7);
  setup_ctx(c, 8, 8, 1'b1);
  p = small_param();
  put_param(region(c) + ParamOffset, p);
  wait_idle();

  for (int i = 0; i < 3; i++) begin
    first = starts();
    d = make_desc(c, opcodes[i], flags[i], 32'hA000_0000 + 32'(i));
    submit(c, d);
    expect_job(c, d, StOk, i);
    check_start(first, c, d, p, flags[i]);
    expect_eq("one start per job", 64'(starts()), 64'(first + 1));
  end
  expect_eq("prng settings snapshot", 64'(prng_cfg), {40'b0, 16'd7, 8'd2});

  // interrupt follows the done bit and its enable
  check_reg(ctx_reg(c, CtxIrq), 32'h1);
  check_reg(RegIrqStatus, 32'h1);
  expect_eq("irq with done pending", 64'(irq), 64'd1);
  write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  check_reg(RegIrqStatus, 32'h0);
  wait_cycles(2);
  expect_eq("irq masked", 64'(irq), 64'd0);
  write_reg(ctx_reg(c, CtxCtrl), 32'h5);
  wait_cycles(2);
  expect_eq("irq unmasked", 64'(irq), 64'd1);
  write_reg(ctx_reg(c, CtxIrq), 32'h1);
  check_reg(ctx_reg(c, CtxIrq), 32'h0);
  wait_cycles(2);
  expect_eq("irq cleared", 64'(irq), 64'd0);
  check_reg(ctx_reg(c, CtxStatus), 32'h0000_0000);

  // sequencer errors are reported and the context goes on
  foreach (results[i]) begin
    u_seq.result = results[i];
    d = make_desc(c, OpEncaps, 8'h08, 32'hB000_0000 + 32'(i));
    submit(c, d);
    expect_job(c, d, results[i], 3 + i);
    check_reg(ctx_reg(c, CtxStatus), {16'b0, results[i], 8'h00});
  end
  u_seq.result = StOk;

  // a run long enough to carry the cycle count into its upper half
  u_seq.run_cycles = 70_000;
  d = make_desc(c, OpEncaps, 8'h08, 32'hB000_0010);
  submit(c, d);
  wait_cycles(70_000);
  expect_job(c, d, StOk, 5);
  u_seq.run_cycles = 40;
  check_reg(ctx_reg(c, CtxCtrl), 32'h5);
  write_reg(ctx_reg(c, CtxIrq), 32'h3);
  write_reg(RegEntropyCutoff, 32'd16);
  write_reg(RegReseedLimit, dpk_tb_pkg::ResetReseedLimit);
endtask

task automatic expect_no_start(input string what, input int first);
  expect_eq(what, 64'(starts()), 64'(first));
endtask

// every descriptor error class
task automatic test_desc_errors();
  int c, first, index;
  desc_t d, base;
  c = 1;
  setup_ctx(c, 32, 32);
  put_param(region(c) + ParamOffset, small_param());
  first = starts();
  index = 0;

  for (int kind = 0; kind < 19; kind++) begin
    base = make_desc(c, OpKeygen, 8'h00, 32'hD000_0000 + 32'(kind));
    d = base;
    unique case (kind)
      0:  d.opcode = 8'd0;
      1:  d.opcode = 8'd4;
      2:  d.flags = 8'h03;
      3:  d.flags = 8'h40;
      4:  d.flags = 8'h80;
      5:  d.extra[0] = 64'h0000_0000_0001_0000;
      6:  d.extra[1] = 64'h0000_0001_0000_0000;
      7:  d.extra[7] = 64'h8000_0000_0000_0000;
      8:  d.extra[8] = 64'h1;
      9:  d.extra[15] = 64'h0000_0100_0000_0000;
      10: d.addr[2] = d.addr[2] + 4;
      11: d.addr[5] = d.addr[5] + 1;
      12: d.flags = 8'h08;
      13: d.flags = 8'h10;
      14: begin
        d.opcode = OpEncaps;
        d.flags  = 8'h00;
      end
      15: d.extra[8] = 64'h0000_0001_0000_0000;
      16: d.addr[8] = d.addr[8] + 4;
      17: d.extra[9] = 64'h8000_0000_0000_0000;
      default: begin
        d.opcode = OpDecaps;
        d.flags  = 8'h02;
      end
    endcase
    submit(c, d);
    wait_record(c);
    check_record(c, StDesc, d.tag, d.opcode, index);
    index++;
  end
  expect_no_start("no start after descriptor errors", first);
  foreach (u_dma.log_q[i]) begin
    if (u_dma.log_q[i].addr == region(c) + ParamOffset) begin
      errors++;
      $error("parameter block fetched after a descriptor error");
    end
  end

  // the context still runs a good job
  d = make_desc(c, OpKeygen, 8'h00, 32'hD000_00FF);
  submit(c, d);
  expect_job(c, d, StOk, index);
  check_start(first, c, d, small_param(), 8'h00);
endtask

// every parameter error class, each block at its own address
task automatic test_param_errors();
  int c, first, index;
  desc_t d;
  param_t p, good;
  logic [31:0] addr;
  logic [7:0] flags;
  logic want_ok;
  c = 2;
  setup_ctx(c, 64, 64);
  good  = small_param();
  index = 0;

  for (int kind = 0; kind < 64; kind++) begin
    p = good;
    want_ok = 1'b0;
    flags = 8'h00;
    unique case (kind)
      0: begin
        p.n = 63;
        p.n_mu = (1 << 24) / 63;
        p.threshold = p.n_mu * 63;
      end
      1: begin
        p.n_mu = p.n_mu + 1;
        p.threshold = (p.n_mu * p.n) & 32'hFF_FFFF;
      end
      2: begin
        p.n_mu = p.n_mu - 1;
        p.threshold = p.n_mu * p.n;
      end
      3:  p.threshold = p.threshold + 1;
      4:  p.omega = 0;
      5:  p.omega = 225;
      6: begin
        p.omega = 224;
        want_ok = 1'b1;
      end
      7:  p.omega_r = 0;
      8:  p.omega_r = 171;
      9: begin
        p.omega_r = 170;
        want_ok   = 1'b1;
      end
      10: p.l = p.l - 128;
      11: begin
        p = make_param(17600, 66, 75, 46, 16, 3);
      end
      12: p = make_param(17669, 66, 75, 130, 66, 1);
      13: begin
        p = make_param(17669, 66, 75, 16, 16, 3);
      end
      14: p = make_param(17669, 66, 75, 86, 20, 1);
      15: begin
        p.delta   = 14;
        p.gen[28] = 8'h00;
        p.gen[29] = 8'h00;
      end
      16: p = make_param(17669, 66, 75, 30, 0, 3);
      17: p = make_param(17669, 66, 75, 63, 33, 2);
      18: begin
        p.dup = 0;
        p.l   = 0;
      end
      19: p.field_poly = 8'h1C;
      20: p.gen[0] = 8'h00;
      21: p.gen[30] = 8'h01;
      22: p.extra[0] = 64'h0001_0000_0000_0000;
      23: p.extra[1] = 64'h0000_0000_0100_0000;
      24: p.extra[1] = 64'h0100_0000_0000_0000;
      25: p.extra[2] = 64'h0100_0000_0000_0000;
      26: p.extra[3] = 64'h0100_0000_0000_0000;
      27: p.extra[12] = 64'h0004_0000_0000_0000;
      28: p.extra[12] = 64'h8000_0000_0000_0000;
      29: begin
        p = make_param(960, 10, 10, 3, 1, 2);
        flags = 8'h04;
      end
      30: begin
        p = make_param(960, 10, 10, 3, 1, 2);
        want_ok = 1'b1;
      end
      31: begin
        p = make_param(1000, 10, 10, 3, 1, 2);
        flags = 8'h04;
        want_ok = 1'b1;
      end
      32: begin
        p = make_param(65535, 1, 1, 46, 16, 11);
        want_ok = 1'b1;
      end
      // reserved bits of the layout
      33: p.extra[13] = 64'h0040_0000_0000_0000;
      34: p.extra[13] = 64'h2000_0000_0000_0000;
      // seed and salt lengths
      35: p.seed_bytes = 0;
      36: begin
        p.seed_bytes = 33;
        p.off_s = 33;
        p.ek_bytes = p.ek_bytes + 1;
        p.dk_bytes = 99;
        p.off_sigma = 33;
        p.off_seed_kem = 66;
      end
      37: begin
        p.seed_bytes = 1;
        p.off_s = 1;
        p.off_sigma = 1;
        p.off_seed_kem = 2;
        want_ok = 1'b1;
      end
      38: p.salt_bytes = 0;
      39: p.salt_bytes = 17;
      40: begin
        p.salt_bytes = 1;
        want_ok = 1'b1;
      end
      // fields inside their buffers
      41: p.ek_bytes = p.ek_bytes - 1;
      42: p.dk_bytes = 95;
      43: p.ct_bytes = p.ct_bytes - 1;
      44: begin
        p.off_s = 16'hFFFF;
        p.ek_bytes = 16'hFFFF;
      end
      45: begin
        p.off_seed_kem = 16'hFFF0;
        p.dk_bytes = 16'hFFFF;
      end
      // overlaps, each with room in the buffer
      46: begin
        p.off_s = 31;
        p.ek_bytes = p.ek_bytes + 8;
      end
      47: begin
        p.off_seed_ek = p.off_s + 2;
        p.ek_bytes = p.ek_bytes + 64;
      end
      48: begin
        p.off_sigma = 31;
        p.dk_bytes  = 128;
      end
      49: begin
        p.off_seed_kem = 40;
        p.dk_bytes = 128;
      end
      50: begin
        p.off_v = p.off_v - 1;
        p.ct_bytes = p.ct_bytes + 8;
      end
      51: begin
        p.off_salt = p.off_salt - 1;
        p.ct_bytes = p.ct_bytes + 8;
      end
      52: begin
        p.off_u = p.off_salt + 8;
        p.ct_bytes = p.ct_bytes + 8 + (p.n + 7) / 8;
      end
      // gaps and any byte offset are fine
      53: begin
        p.off_seed_ek = 3;
        p.off_s = 41;
        p.ek_bytes = p.ek_bytes + 20;
        p.off_seed_dk = 70;
        p.off_sigma = 5;
        p.off_seed_kem = 37;
        p.dk_bytes = 103;
        p.off_salt = 1;
        p.off_u = 19;
        p.off_v = 19 + (p.n + 7) / 8;
        p.ct_bytes = p.off_v + p.l / 8 + 3;
        want_ok = 1'b1;
      end
      // ciphertext ram bound, with the salt at the very end
      54: begin
        p.ct_bytes = 16384;
        p.off_salt = 16384 - 16;
        want_ok = 1'b1;
      end
      55: begin
        p.ct_bytes = 16385;
        p.off_salt = 16385 - 16;
      end
      // orders
      56: p.order_h = 16'h0000;
      57: p.order_h = 16'h0048;
      58: p.order_g = 16'h0048;
      59: p.order_j = 16'h4A88;
      60: p.order_j = 16'h5688;
      61: begin
        p.order_g = 16'h8011;
        p.order_h = 16'h8001;
        p.order_j = 16'hC688;
        p.dom_first_i = 1'b1;
        p.dom_first_xof = 1'b1;
        want_ok = 1'b1;
      end
      62: p.order_g = 16'h0288;
      default: begin
        p.order_j = 16'h0313;
        want_ok   = 1'b1;
      end
    endcase
    addr = region(c) + ParamOffset + 32'(ParamBytes * kind);
    put_param(addr, p);
    d = make_desc(c, OpKeygen, flags, 32'hE000_0000 + 32'(kind));
    d.addr[1] = addr;
    first = starts();
    submit(c, d);
    wait_record(c);
    check_record(c, want_ok ? StOk : StParam, d.tag, d.opcode, index);
    if (want_ok) check_start(first, c, d, p, flags);
    else expect_no_start($sformatf("no start after parameter error %0d", kind), first);
    index++;
  end
endtask

// buffer and parameter block windows, and ring faults
task automatic test_window_errors();
  int c, first, index;
  desc_t d;
  param_t p, sized;
  logic [31:0] top, ek_bytes, ct_bytes, addr;
  dpk_status_e want;
  c = 4;
  setup_ctx(c, 32, 32);
  p = small_param();
  put_param(region(c) + ParamOffset, p);
  top = region(c) + RegionBytes;
  ek_bytes = 32 + 8 * 277;
  ct_bytes = 8 * 277 + 8 * 276 + 16;
  index = 0;

  // buffer sizes that are not whole words, checked rounded up
  sized = small_param();
  sized.ek_bytes = 3001;
  sized.dk_bytes = 100;
  sized.ct_bytes = sized.ct_bytes + 20;
  put_param(region(c) + ParamOffset + ParamBytes, sized);

  for (int kind = 0; kind < 20; kind++) begin
    d = make_desc(c, OpKeygen, 8'h00, 32'hF000_0000 + 32'(kind));
    want = StWindow;
    if (kind >= 14) d.addr[1] = region(c) + ParamOffset + ParamBytes;
    unique case (kind)
      0:  d.addr[1] = top - 120;
      1: begin
        d.addr[1] = top - 128;
        put_param(d.addr[1], p);
        want = StOk;
      end
      2:  d.addr[2] = top - ek_bytes + 8;
      3: begin
        d.addr[2] = top - ek_bytes;
        want = StOk;
      end
      4:  d.addr[4] = region(c) - 8;
      5:  d.addr[3] = top;
      6: begin
        d.opcode  = OpEncaps;
        d.flags   = 8'h10;
        d.addr[5] = top - ct_bytes + 8;
      end
      7: begin
        d.opcode = OpEncaps;
        d.flags = 8'h10;
        d.addr[5] = top - ct_bytes;
        want = StOk;
      end
      8: begin
        d.opcode  = OpEncaps;
        d.flags   = 8'h08;
        d.addr[6] = region(c + 1);
      end
      9: begin
        d.opcode = OpEncaps;
        d.flags = 8'h10;
        d.addr[6] = region(c + 1);
        d.addr[7] = 32'h0;
        want = StOk;
      end
      10: begin
        d.addr[5] = 32'h0;
        d.addr[6] = 32'h0;
        want = StOk;
      end
      11: begin
        d.opcode  = OpDecaps;
        d.flags   = 8'h10;
        d.addr[3] = top - 88;
      end
      12: begin
        d.opcode  = OpDecaps;
        d.flags   = 8'h18;
        d.addr[7] = top - 24;
      end
      13: begin
        d.opcode = OpDecaps;
        d.flags = 8'h18;
        d.addr[7] = top - 32;
        want = StOk;
      end
      14: begin
        d.addr[2] = top - 3008;
        want = StOk;
      end
      15: d.addr[2] = top - 3000;
      16: begin
        d.addr[3] = top - 104;
        want = StOk;
      end
      17: d.addr[4] = top - 96;
      18: begin
        d.opcode = OpEncaps;
        d.flags = 8'h10;
        d.addr[5] = top - 8 * ((sized.ct_bytes + 7) / 8);
        want = StOk;
      end
      default: begin
        d.opcode  = OpEncaps;
        d.flags   = 8'h10;
        d.addr[5] = top - 8 * ((sized.ct_bytes + 7) / 8) + 8;
      end
    endcase
    first = starts();
    submit(c, d);
    wait_record(c);
    check_record(c, want, d.tag, d.opcode, index);
    if (want == StOk) check_start(first, c, d, (kind >= 14) ? sized : p, d.flags);
    else expect_no_start($sformatf("no start after window error %0d", kind), first);
    index++;
  end

  // the dma checks the parameter read only, the host checks its ring accesses itself
  foreach (u_dma.log_q[i]) begin
    addr = u_dma.log_q[i].addr;
    if (addr >= region(c) && addr < top) begin
      checks++;
      if (u_dma.log_q[i].check != (!u_dma.log_q[i].write && addr >= region(c) + ParamOffset)) begin
        errors++;
        $error("window check flag %0b for command at %h", u_dma.log_q[i].check, addr);
      end
      if (addr == top - 120) begin
        errors++;
        $error("parameter block outside the window was fetched");
      end
    end
  end
  check_ring_faults();
endtask

task automatic check_ring_faults();
  int c, fetched;
  desc_t d;
  c = 5;
  setup_ctx(c, 8, 8);
  put_param(region(c) + ParamOffset, small_param());

  // descriptor ring outside the window
  write_reg(ctx_reg(c, CtxDescBase), region(c) - 32'h1000);
  fetched = commands();
  d = make_desc(c, OpKeygen, 8'h00, 32'h5500_0001);
  u_dma.write_word(region(c) - 32'h1000, {d.tag, 16'b0, d.flags, d.opcode});
  tail_tb[c] = 1;
  doorbell(c);
  wait_cycles(100);
  check_reg(ctx_reg(c, CtxCtrl), 32'h0);
  check_reg(ctx_reg(c, CtxStatus), 32'h0000_000A);
  check_reg(ctx_reg(c, CtxIrq), 32'h2);
  check_reg(ctx_reg(c, CtxDescHead), 32'h0);
  check_reg(ctx_reg(c, CtxCplTail), 32'h0);
  expect_eq("nothing fetched after a ring fault", 64'(commands()), 64'(fetched));

  // corrected and enabled again, the same slot runs
  write_reg(ctx_reg(c, CtxDescBase), region(c) + DescOffset);
  tail_tb[c] = 0;
  put_desc(c, d);
  write_reg(ctx_reg(c, CtxIrq), 32'h2);
  write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  expect_job(c, d, StOk, 0);
  check_reg(ctx_reg(c, CtxStatus), 32'h0000_0000);

  // completion slot outside the window
  write_reg(ctx_reg(c, CtxIrq), 32'h1);
  write_reg(ctx_reg(c, CtxWinEnd), region(c) + CplOffset + 32'(CplBytes * cpl_read_tb[c]) + 8);
  fetched = commands();
  d = make_desc(c, OpKeygen, 8'h00, 32'h5500_0002);
  submit(c, d);
  wait_cycles(100);
  check_reg(ctx_reg(c, CtxStatus), 32'h0000_000A);
  check_reg(ctx_reg(c, CtxIrq), 32'h2);
  check_reg(ctx_reg(c, CtxDescHead), 32'h1);
  expect_eq("nothing fetched after a completion ring fault", 64'(commands()), 64'(fetched));
  write_reg(ctx_reg(c, CtxWinEnd), region(c) + RegionBytes);
  write_reg(ctx_reg(c, CtxIrq), 32'h2);
  write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  expect_job(c, d, StOk, 1);
endtask

// bus errors on the host's own accesses
task automatic test_bus_errors();
  int c;
  desc_t d;
  logic [31:0] slot;
  c = 6;
  setup_ctx(c, 8, 8);
  put_param(region(c) + ParamOffset, small_param());

  // descriptor fetch, tag and opcode are zero
  slot = region(c) + DescOffset;
  u_dma.bus_err_lo = slot + 64;
  u_dma.bus_err_hi = slot + 72;
  d = make_desc(c, OpKeygen, 8'h00, 32'h6600_0001);
  submit(c, d);
  wait_record(c);
  check_record(c, StBus, 32'h0, 8'h00, 0);

  // parameter block fetch
  u_dma.bus_err_lo = region(c) + ParamOffset + 120;
  u_dma.bus_err_hi = region(c) + ParamOffset + 128;
  d = make_desc(c, OpDecaps, 8'h10, 32'h6600_0002);
  submit(c, d);
  expect_job(c, d, StBus, 1);

  // completion write is a ring fault
  slot = region(c) + CplOffset + 32'(CplBytes * cpl_read_tb[c]);
  u_dma.bus_err_lo = slot;
  u_dma.bus_err_hi = slot + 16;
  d = make_desc(c, OpKeygen, 8'h00, 32'h6600_0003);
  submit(c, d);
  wait_cycles(400);
  check_reg(ctx_reg(c, CtxCplTail), 32'(cpl_read_tb[c]));
  check_reg(ctx_reg(c, CtxStatus), {16'b0, StBus, 8'h08});
  check_reg(ctx_reg(c, CtxIrq), 32'h3);
  check_reg(ctx_reg(c, CtxCtrl), 32'h0);
  u_dma.bus_err_lo = '1;
  u_dma.bus_err_hi = '1;
  write_reg(ctx_reg(c, CtxIrq), 32'h3);
endtask

// a full completion ring holds its context back while another goes on
task automatic test_full_ring();
  desc_t d7[3], d8[3];
  setup_ctx(7, 8, 2);
  setup_ctx(8, 8, 8);
  put_param(region(7) + ParamOffset, small_param());
  put_param(region(8) + ParamOffset, small_param());
  for (int i = 0; i < 3; i++) begin
    d7[i] = make_desc(7, OpKeygen, 8'h00, 32'h7700_0000 + 32'(i));
    d8[i] = make_desc(8, OpKeygen, 8'h00, 32'h8800_0000 + 32'(i));
    put_desc(7, d7[i]);
    put_desc(8, d8[i]);
  end
  doorbell(7);
  doorbell(8);
  for (int i = 0; i < 3; i++) expect_job(8, d8[i], StOk, i);
  check_reg(ctx_reg(7, CtxCplTail), 32'h1);
  check_reg(ctx_reg(7, CtxDescHead), 32'h1);
  check_reg(ctx_reg(7, CtxStatus), 32'h0000_0006);
  for (int i = 0; i < 3; i++) begin
    wait_record(7);
    check_record(7, StOk, d7[i].tag, d7[i].opcode, i);
  end
  check_reg(ctx_reg(7, CtxStatus), 32'h0000_0000);
endtask

// sixteen pending contexts are admitted in order, twice around
task automatic test_round_robin();
  desc_t d[NumCtx][2];
  int first, fetched;
  logic [31:0] addr;
  reset_dut(3);
  wait_idle();
  u_seq.hold = 1'b1;
  for (int c = 0; c < NumCtx; c++) begin
    setup_ctx(c, 4, 4);
    put_param(region(c) + ParamOffset, small_param());
    for (int i = 0; i < 2; i++) begin
      d[c][i] = make_desc(c, OpEncaps, 8'h10, 32'h1600_0000 + 32'(16 * i + c));
      put_desc(c, d[c][i]);
    end
    doorbell(c);
  end
  wait_cycles(50);
  expect_eq("no admission while the sequencer is busy", 64'(commands()), 64'd0);
  first = starts();
  u_seq.hold = 1'b0;
  for (int i = 0; i < 2; i++) for (int c = 0; c < NumCtx; c++) expect_job(c, d[c][i], StOk, i);
  for (int k = 0; k < 2 * NumCtx; k++)
    expect_eq($sformatf("admission %0d", k), 64'(u_seq.start_q[first+k].ctx), 64'(k % NumCtx));
  fetched = 0;
  foreach (u_dma.log_q[i]) begin
    if (!u_dma.log_q[i].write) begin
      addr = region(fetched / 2 % NumCtx);
      if (fetched % 2 == 0) addr += DescOffset + 32'(DescBytes * (fetched / (2 * NumCtx)));
      else addr += ParamOffset;
      expect_eq("fetch order", 64'(u_dma.log_q[i].addr), 64'(addr));
      fetched++;
    end
  end
endtask

// descriptor and completion indices wrap at the ring size
task automatic test_ring_wrap();
  int c;
  desc_t d[8];
  c = 9;
  setup_ctx(c, 3, 3);
  put_param(region(c) + ParamOffset, small_param());
  for (int i = 0; i < 4; i++) begin
    d[i] = make_desc(c, OpKeygen, 8'h00, 32'h9900_0000 + 32'(i));
    submit(c, d[i]);
    expect_job(c, d[i], StOk, i % 3);
  end
  for (int i = 4; i < 8; i += 2) begin
    d[i]   = make_desc(c, OpKeygen, 8'h00, 32'h9900_0000 + 32'(i));
    d[i+1] = make_desc(c, OpKeygen, 8'h00, 32'h9900_0000 + 32'(i + 1));
    put_desc(c, d[i]);
    put_desc(c, d[i+1]);
    doorbell(c);
    expect_job(c, d[i], StOk, i % 3);
    expect_job(c, d[i+1], StOk, (i + 1) % 3);
  end
  check_reg(ctx_reg(c, CtxDescHead), 32'(8 % 3));
  check_reg(ctx_reg(c, CtxCplTail), 32'(8 % 3));
  expect_eq("completion slot after wrap", u_dma.read_word(region(c) + CplOffset + 16), {
            12'b0, 4'(c), OpKeygen, StOk, 32'h9900_0007});
endtask

task automatic wait_starts(input int count);
  int guard;
  guard = 0;
  while (starts() < count) begin
    @(posedge clk);
    guard++;
    if (guard > Timeout) $fatal(1, "sequencer never started");
  end
endtask

task automatic wait_command(input logic write, input logic [31:0] addr, input int after);
  int   guard;
  logic seen;
  guard = 0;
  seen  = 1'b0;
  while (!seen) begin
    @(posedge clk);
    for (int i = after; i < u_dma.log_q.size(); i++)
    if (u_dma.log_q[i].write == write && u_dma.log_q[i].addr == addr) seen = 1'b1;
    guard++;
    if (guard > Timeout) $fatal(1, "command at %h never issued", addr);
  end
endtask

// abort of a running job, of a job still in admission and of an idle context
task automatic test_abort();
  int c, first, aborts, fetched;
  desc_t d[5];
  c = 10;
  setup_ctx(c, 8, 8);
  put_param(region(c) + ParamOffset, small_param());

  // running in the sequencer
  u_seq.run_cycles = 2000;
  first = starts();
  aborts = u_seq.aborts_seen;
  d[0] = make_desc(c, OpKeygen, 8'h00, 32'hAB00_0000);
  d[1] = make_desc(c, OpKeygen, 8'h00, 32'hAB00_0001);
  put_desc(c, d[0]);
  put_desc(c, d[1]);
  doorbell(c);
  wait_starts(first + 1);
  wait_cycles(20);
  write_reg(ctx_reg(c, CtxCtrl), 32'h2);
  expect_job(c, d[0], StAbort, 0);
  expect_eq("abort reached the sequencer", 64'(u_seq.aborts_seen), 64'(aborts + 1));
  check_reg(ctx_reg(c, CtxCtrl), 32'h0);
  check_reg(ctx_reg(c, CtxStatus), {16'b0, StAbort, 8'h02});
  check_reg(ctx_reg(c, CtxDescHead), 32'h1);
  u_seq.run_cycles = 40;
  write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  expect_job(c, d[1], StOk, 1);

  // aborted while the host fetches the descriptor
  u_dma.extra_latency = 40;
  first = starts();
  fetched = commands();
  d[2] = make_desc(c, OpKeygen, 8'h00, 32'hAB00_0002);
  submit(c, d[2]);
  wait_command(1'b0, region(c) + DescOffset + 32'(DescBytes * 2), fetched);
  write_reg(ctx_reg(c, CtxCtrl), 32'h2);
  expect_job(c, d[2], StAbort, 2);
  expect_no_start("no start after an abort in admission", first);
  u_dma.extra_latency = 0;

  // idle context, pending descriptor stays
  wait_idle();
  u_seq.hold = 1'b1;
  write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  d[3] = make_desc(c, OpKeygen, 8'h00, 32'hAB00_0003);
  submit(c, d[3]);
  write_reg(ctx_reg(c, CtxCtrl), 32'h3);
  check_reg(ctx_reg(c, CtxCtrl), 32'h0);
  u_seq.hold = 1'b0;
  wait_cycles(200);
  check_reg(ctx_reg(c, CtxDescHead), 32'h3);
  check_reg(ctx_reg(c, CtxCplTail), 32'h3);
  check_reg(ctx_reg(c, CtxStatus), {16'b0, StAbort, 8'h02});
  write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  expect_job(c, d[3], StOk, 3);

  // admitted, fetch not yet accepted, nothing is consumed
  u_dma.ready_pct = 0;
  fetched = commands();
  d[4] = make_desc(c, OpKeygen, 8'h00, 32'hAB00_0004);
  submit(c, d[4]);
  wait_busy();
  write_reg(ctx_reg(c, CtxCtrl), 32'h2);
  wait_idle();
  u_dma.ready_pct = 70;
  expect_eq("no fetch after an early abort", 64'(commands()), 64'(fetched));
  check_reg(ctx_reg(c, CtxDescHead), 32'h4);
  check_reg(ctx_reg(c, CtxCplTail), 32'h4);
  check_reg(ctx_reg(c, CtxCtrl), 32'h0);
  write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  expect_job(c, d[4], StOk, 4);
endtask

task automatic wait_busy();
  logic [31:0] data;
  int guard;
  guard = 0;
  do begin
    read_reg(RegStatus, data);
    guard++;
    if (guard > Timeout / 8) $fatal(1, "no admission");
  end while ((data & 32'h4) == 0);
endtask

task automatic check_alarm_status(input logic latched, input logic level);
  logic [31:0] data;
  read_reg(RegStatus, data);
  expect_eq("alarm status bits", 64'(data & 32'h3), 64'({level, latched}));
  read_reg(RegIrqStatus, data);
  expect_eq("alarm interrupt bit", 64'(data & 32'h1_0000), 64'({latched, 16'b0}));
endtask

// alarm in a running job, during a record write and while idle
task automatic test_alarm();
  int c, first, fetched;
  desc_t d[5];
  logic [31:0] slot;
  c = 12;
  setup_ctx(c, 8, 8);
  put_param(region(c) + ParamOffset, small_param());

  // running job ends with alarm, record waits for the input to drop
  u_seq.run_cycles = 2000;
  first = starts();
  d[0] = make_desc(c, OpKeygen, 8'h00, 32'hA1A1_0000);
  submit(c, d[0]);
  wait_starts(first + 1);
  wait_cycles(10);
  alarm <= 1'b1;
  wait_cycles(5);
  check_reg(RegStatus, {20'b0, 4'(c), 8'h0F});
  check_alarm_status(1'b1, 1'b1);
  expect_eq("irq on alarm", 64'(irq), 64'd1);
  wait_cycles(100);
  check_reg(ctx_reg(c, CtxCplTail), 32'h0);
  write_reg(RegAlarmClear, 32'h1);
  check_alarm_status(1'b1, 1'b1);
  alarm <= 1'b0;
  expect_job(c, d[0], StAlarm, 0);
  check_alarm_status(1'b1, 1'b0);
  check_reg(ctx_reg(c, CtxCtrl), 32'h1);
  u_seq.run_cycles = 40;

  // admission waits for the clear
  first = starts();
  d[1] = make_desc(c, OpEncaps, 8'h10, 32'hA1A1_0001);
  submit(c, d[1]);
  wait_cycles(200);
  expect_no_start("no admission while the alarm is latched", first);
  check_reg(ctx_reg(c, CtxDescHead), 32'h1);
  write_reg(RegAlarmClear, 32'h1);
  check_alarm_status(1'b0, 1'b0);
  expect_job(c, d[1], StOk, 1);
  expect_eq("irq after clear", 64'(irq), 64'd0);

  // alarm while the record is being written, written again with alarm
  u_dma.extra_latency = 30;
  fetched = commands();
  slot = region(c) + CplOffset + 32'(CplBytes * cpl_read_tb[c]);
  d[2] = make_desc(c, OpKeygen, 8'h00, 32'hA1A1_0002);
  submit(c, d[2]);
  wait_command(1'b1, slot, fetched);
  alarm <= 1'b1;
  wait_cycles(60);
  alarm <= 1'b0;
  expect_job(c, d[2], StAlarm, 2);
  check_reg(ctx_reg(c, CtxCplTail), 32'h3);
  wait_idle();
  check_reg(ctx_reg(c, CtxCplTail), 32'h3);
  u_dma.extra_latency = 0;
  write_reg(RegAlarmClear, 32'h1);

  // alarm after the fetch is accepted and before its first word, the descriptor stays in its ring
  u_dma.extra_latency = 40;
  fetched = commands();
  first = starts();
  d[3] = make_desc(c, OpKeygen, 8'h00, 32'hA1A1_0003);
  submit(c, d[3]);
  wait_command(1'b0, region(c) + DescOffset + 32'(DescBytes * 3), fetched);
  alarm <= 1'b1;
  wait_cycles(10);
  alarm <= 1'b0;
  wait_idle();
  check_reg(ctx_reg(c, CtxDescHead), 32'h3);
  check_reg(ctx_reg(c, CtxCplTail), 32'h3);
  expect_no_start("no start after an alarm in admission", first);
  u_dma.extra_latency = 0;
  write_reg(RegAlarmClear, 32'h1);
  check_alarm_status(1'b0, 1'b0);
  expect_job(c, d[3], StOk, 3);

  // alarm before the fetch is accepted, the descriptor stays in its ring
  u_dma.ready_pct = 0;
  fetched = commands();
  d[4] = make_desc(c, OpDecaps, 8'h10, 32'hA1A1_0004);
  submit(c, d[4]);
  wait_busy();
  alarm <= 1'b1;
  wait_cycles(10);
  alarm <= 1'b0;
  wait_idle();
  u_dma.ready_pct = 70;
  expect_eq("no fetch after an early alarm", 64'(commands()), 64'(fetched));
  check_reg(ctx_reg(c, CtxDescHead), 32'h4);
  check_reg(ctx_reg(c, CtxCplTail), 32'h4);
  check_reg(ctx_reg(c, CtxCtrl), 32'h1);
  wait_cycles(100);
  check_reg(ctx_reg(c, CtxDescHead), 32'h4);
  write_reg(RegAlarmClear, 32'h1);
  expect_job(c, d[4], StOk, 4);
endtask

// beats of the running read taken by the host
task automatic wait_beats(input int count);
  int taken, guard;
  taken = 0;
  guard = 0;
  while (taken < count) begin
    @(posedge clk);
    if (rd_strm.valid && rd_ready) taken++;
    guard++;
    if (guard > Timeout) $fatal(1, "only %0d of %0d beats arrived", taken, count);
  end
endtask

// alarm at points of the descriptor fetch: before all 16 beats are in, the descriptor stays and
// runs after ALARM_CLEAR, after them it completes with ALARM
task automatic test_alarm_fetch();
  int c, first, fetched, index;
  int beats[5] = '{0, 1, 5, 8, 12};
  logic [31:0] slot;
  desc_t d;
  reset_dut(3);
  wait_idle();
  c = 1;
  setup_ctx(c, 4, 8);
  put_param(region(c) + ParamOffset, small_param());
  index = 0;

  foreach (beats[i]) begin
    u_dma.extra_latency = (beats[i] == 0) ? 40 : 0;
    fetched = commands();
    first = starts();
    slot = region(c) + DescOffset + 32'(DescBytes * tail_tb[c]);
    d = make_desc(c, OpKeygen, 8'h00, 32'hA2A2_0000 + 32'(i));
    submit(c, d);
    wait_command(1'b0, slot, fetched);
    wait_beats(beats[i]);
    alarm <= 1'b1;
    wait_cycles(30);
    alarm <= 1'b0;
    wait_idle();
    wait_cycles(50);
    check_reg(ctx_reg(c, CtxDescHead), 32'(index));
    check_reg(ctx_reg(c, CtxCplTail), 32'(cpl_read_tb[c]));
    expect_no_start($sformatf("no start after an alarm at beat %0d", beats[i]), first);
    u_dma.extra_latency = 0;
    write_reg(RegAlarmClear, 32'h1);
    check_alarm_status(1'b0, 1'b0);
    expect_job(c, d, StOk, index);
    check_reg(ctx_reg(c, CtxDescHead), 32'(ring_step(index, 4)));
    index = ring_step(index, 4);
  end

  // every beat in and the fetch not yet done
  u_dma.extra_latency = 30;
  fetched = commands();
  first = starts();
  slot = region(c) + DescOffset + 32'(DescBytes * tail_tb[c]);
  d = make_desc(c, OpEncaps, 8'h10, 32'hA2A2_0010);
  submit(c, d);
  wait_command(1'b0, slot, fetched);
  wait_beats(DescWords);
  alarm <= 1'b1;
  wait_cycles(30);
  alarm <= 1'b0;
  expect_job(c, d, StAlarm, index);
  expect_no_start("no start after an alarm past the last beat", first);
  check_reg(ctx_reg(c, CtxDescHead), 32'(ring_step(index, 4)));
  u_dma.extra_latency = 0;
  write_reg(RegAlarmClear, 32'h1);
  check_alarm_status(1'b0, 1'b0);
endtask

// one alarm pulse inside a clock period, rising offset units after the edge
task automatic pulse_alarm(input int offset, input int width);
  @(posedge clk);
  #(offset);
  alarm = 1'b1;
  #(width);
  alarm = 1'b0;
endtask

// edges from the pulse until the synchronized level is high
task automatic expect_seen(input string what);
  int edges;
  edges = 0;
  do begin
    @(posedge clk);
    #1;
    edges++;
  end while (alarm_sync !== 1'b1 && edges < 8);
  checks++;
  if (edges != 2 && edges != 3) begin
    errors++;
    $error("%s: alarm level high after %0d edges", what, edges);
  end
endtask

// alarm pulses shorter than a clock period, while idle, in a job and while the clock is stopped
task automatic test_alarm_pulse();
  int c, first;
  desc_t d;
  c = 5;
  setup_ctx(c, 4, 8);
  put_param(region(c) + ParamOffset, small_param());

  // idle, no edge inside the pulse
  for (int offset = 1; offset < 9; offset += 2) begin
    pulse_alarm(offset, 9 - offset);
    expect_seen($sformatf("pulse at %0d", offset));
    wait_cycles(10);
    check_alarm_status(1'b1, 1'b0);
    expect_eq("irq after a short pulse", 64'(irq), 64'd1);
    write_reg(RegAlarmClear, 32'h1);
    check_alarm_status(1'b0, 1'b0);
    expect_eq("irq after clear", 64'(irq), 64'd0);
  end

  // running job stops and completes with ALARM
  u_seq.run_cycles = 2000;
  first = starts();
  d = make_desc(c, OpKeygen, 8'h00, 32'hA3A3_0000);
  submit(c, d);
  wait_starts(first + 1);
  wait_cycles(20);
  pulse_alarm(3, 1);
  expect_seen("pulse in a job");
  expect_job(c, d, StAlarm, 0);
  check_alarm_status(1'b1, 1'b0);
  u_seq.run_cycles = 40;
  write_reg(RegAlarmClear, 32'h1);
  d = make_desc(c, OpKeygen, 8'h00, 32'hA3A3_0001);
  submit(c, d);
  expect_job(c, d, StOk, 1);

  // pulse while the clock stands, seen once it runs
  @(negedge clk);
  clk_run = 1'b0;
  #20;
  alarm = 1'b1;
  #2;
  alarm = 1'b0;
  #20;
  clk_run = 1'b1;
  expect_seen("pulse with the clock stopped");
  wait_cycles(10);
  check_alarm_status(1'b1, 1'b0);
  write_reg(RegAlarmClear, 32'h1);
  check_alarm_status(1'b0, 1'b0);
endtask

// reset in the middle of a job and of a register write, then an access in the first cycle
task automatic test_reset_in_traffic();
  int c, first;
  desc_t d;
  logic [31:0] data;
  logic [1:0] resp;
  c = 0;
  setup_ctx(c, 8, 8);
  put_param(region(c) + ParamOffset, small_param());
  u_seq.run_cycles = 500;
  first = starts();
  d = make_desc(c, OpKeygen, 8'h00, 32'h5E5E_0000);
  submit(c, d);
  wait_starts(first + 1);

  // a write accepted but not answered
  awvalid <= 1'b1;
  awaddr  <= ctx_reg(c, CtxCplHead);
  wvalid  <= 1'b1;
  wdata   <= 32'h7;
  wstrb   <= 4'hF;
  do @(posedge clk); while (!(awready && wready));
  awvalid <= 1'b0;
  wvalid  <= 1'b0;
  rst_n   <= 1'b0;
  for (int i = 0; i < 4; i++) begin
    @(posedge clk);
    expect_eq("ports quiet in reset", 64'({awready, wready, arready, bvalid, rvalid, irq}), 64'd0);
  end

  // release with requests waiting in the first cycle
  u_seq.run_cycles = 40;
  rst_n <= 1'b1;
  fork
    begin
      write_resp(ctx_reg(c, CtxDescSize), 32'h0000_0011, 4'hF, 0, resp);
      expect_eq("write after reset", 64'(resp), 64'(Okay));
    end
    begin
      read_resp(RegId, data, resp);
      expect_eq("read after reset", {30'b0, resp, data}, {30'b0, Okay, 32'h4450_4B4D});
    end
    begin
      @(posedge clk);
      expect_eq("ready low in the first cycle", 64'({awready, wready, arready}), 64'd0);
    end
  join
  check_reg(RegStatus, 32'h8);
  check_reg(ctx_reg(c, CtxDescSize), 32'h11);
  check_reg(ctx_reg(c, CtxCplHead), 32'h0);
  check_reg(ctx_reg(c, CtxDescHead), 32'h0);
  check_reg(ctx_reg(c, CtxCtrl), 32'h0);
endtask

// abort swept across the end of a job, the completion wins where they meet
task automatic test_abort_race();
  int c, first, index, aborted, finished;
  longint start_cycle;
  desc_t d;
  logic [7:0] status;
  c = 11;
  setup_ctx(c, 16, 16);
  put_param(region(c) + ParamOffset, small_param());
  u_seq.run_cycles = 60;
  u_seq.settle_cycles = 2;
  aborted = 0;
  finished = 0;
  index = 0;
  for (int offset = -12; offset <= 4; offset++) begin
    first = starts();
    d = make_desc(c, OpKeygen, 8'h00, 32'hCC00_0000 + 32'(offset + 100));
    submit(c, d);
    wait_starts(first + 1);
    start_cycle = u_seq.start_q[first].cycle;
    while (u_seq.cycle < start_cycle + 60 + longint'(offset)) @(posedge clk);
    write_reg(ctx_reg(c, CtxCtrl), 32'h2);
    wait_record(c);
    status = 8'(u_dma.read_word(region(c) + CplOffset + 32'(CplBytes * cpl_read_tb[c])) >> 32);
    if (status == StAbort) aborted++;
    if (status == StOk) finished++;
    check_record(c, status == StAbort ? StAbort : StOk, d.tag, d.opcode, index);
    check_reg(ctx_reg(c, CtxCtrl), 32'h0);
    write_reg(ctx_reg(c, CtxCtrl), 32'h1);
    index = ring_step(index, 16);
  end
  checks++;
  if (aborted == 0 || finished == 0) begin
    errors++;
    $error("abort sweep saw %0d aborts and %0d completions", aborted, finished);
  end
  u_seq.run_cycles = 40;
  u_seq.settle_cycles = 8;
endtask

// abort and alarm in each admission step before the sequencer starts
task automatic test_admission_steps();
  int c, first, fetched, index;
  desc_t d;
  logic [1:0] resp;
  c = 13;
  setup_ctx(c, 16, 16);
  put_param(region(c) + ParamOffset, small_param());
  index = 0;

  // abort swept over the first cycles after admission, before any fetch is accepted
  d = make_desc(c, OpKeygen, 8'h00, 32'hAD00_0000);
  put_desc(c, d);
  fetched = commands();
  for (int offset = 0; offset < 8; offset++) begin
    wait_idle();
    u_seq.hold = 1'b1;
    u_dma.ready_pct = 0;
    write_reg(ctx_reg(c, CtxCtrl), 32'h1);
    doorbell(c);
    wait_cycles(20);
    u_seq.hold = 1'b0;
    wait_cycles(offset);
    write_resp(ctx_reg(c, CtxCtrl), 32'h2, 4'hF, 0, resp);
    expect_eq("abort write response", 64'(resp), 64'(Okay));
    wait_idle();
  end
  u_dma.ready_pct = 70;
  expect_eq("no fetch after aborts in admission", 64'(commands()), 64'(fetched));
  check_reg(ctx_reg(c, CtxDescHead), 32'h0);
  check_reg(ctx_reg(c, CtxCplTail), 32'h0);
  write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  expect_job(c, d, StOk, index++);

  // abort and alarm while the parameter block is read
  u_dma.extra_latency = 40;
  for (int kind = 0; kind < 2; kind++) begin
    first = starts();
    fetched = commands();
    d = make_desc(c, OpKeygen, 8'h00, 32'hAD00_0010 + 32'(kind));
    submit(c, d);
    wait_command(1'b0, region(c) + ParamOffset, fetched);
    if (kind == 0) begin
      write_reg(ctx_reg(c, CtxCtrl), 32'h2);
    end else begin
      alarm <= 1'b1;
      wait_cycles(8);
      alarm <= 1'b0;
    end
    expect_job(c, d, kind == 0 ? StAbort : StAlarm, index++);
    expect_no_start("no start after a stop in the parameter read", first);
    write_reg(RegAlarmClear, 32'h1);
    write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  end
  u_dma.extra_latency = 0;

  // abort and alarm while the sequencer is not yet ready to start
  for (int kind = 0; kind < 2; kind++) begin
    first = starts();
    fetched = commands();
    d = make_desc(c, OpEncaps, 8'h10, 32'hAD00_0020 + 32'(kind));
    submit(c, d);
    wait_command(1'b0, region(c) + ParamOffset, fetched);
    u_seq.hold = 1'b1;
    wait_cycles(60);
    if (kind == 0) begin
      write_reg(ctx_reg(c, CtxCtrl), 32'h2);
    end else begin
      alarm <= 1'b1;
      wait_cycles(8);
      alarm <= 1'b0;
    end
    wait_record(c);
    check_record(c, kind == 0 ? StAbort : StAlarm, d.tag, d.opcode, index++);
    expect_no_start("no start after a stop before the sequencer", first);
    u_seq.hold = 1'b0;
    write_reg(RegAlarmClear, 32'h1);
    write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  end
  check_alarm_status(1'b0, 1'b0);

  // abort and alarm swept from the parameter read into the sequencer run
  u_dma.ready_pct = 100;
  u_dma.data_pct  = 100;
  for (int kind = 0; kind < 2; kind++) begin
    for (int offset = 0; offset < 48; offset++) begin
      fetched = commands();
      d = make_desc(c, OpKeygen, 8'h00, 32'hAD01_0000 + 32'(offset + 64 * kind));
      submit(c, d);
      wait_command(1'b0, region(c) + ParamOffset, fetched);
      wait_cycles(offset);
      if (kind == 0) begin
        write_resp(ctx_reg(c, CtxCtrl), 32'h2, 4'hF, 0, resp);
      end else begin
        alarm <= 1'b1;
        wait_cycles(4);
        alarm <= 1'b0;
      end
      wait_record(c);
      check_record(c, kind == 0 ? StAbort : StAlarm, d.tag, d.opcode, index);
      index = ring_step(index, 16);
      write_reg(RegAlarmClear, 32'h1);
      write_reg(ctx_reg(c, CtxCtrl), 32'h1);
    end
  end
  u_dma.ready_pct = 70;
  u_dma.data_pct  = 80;
endtask

// random traffic on four contexts, every record checked once and in order
typedef struct {
  logic [31:0] tag;
  logic [7:0]  opcode;
  dpk_status_e status;
  int          index;
  logic        supplied;
} expect_t;

task automatic drain_records(input int c, inout expect_t pending[$], input bit consume);
  logic [31:0] tail;
  expect_t e;
  read_reg(ctx_reg(c, CtxCplTail), tail);
  while (int'(tail) != cpl_read_tb[c]) begin
    if (pending.size() == 0) begin
      errors++;
      $error("context %0d: record without a descriptor", c);
      return;
    end
    e = pending.pop_front();
    check_record(c, e.status, e.tag, e.opcode, e.index, consume, e.supplied);
    if (!consume) return;
  end
endtask

task automatic test_random_traffic();
  localparam int Contexts = 4;
  expect_t pending[Contexts][$];
  int outstanding[Contexts];
  desc_t d;
  param_t bad;
  expect_t e;
  int c, kind, guard;
  logic [7:0] opcodes[3] = '{OpKeygen, OpEncaps, OpDecaps};
  logic [7:0] flags  [3] = '{8'h01, 8'h0A, 8'h14};

  reset_dut(3);
  wait_idle();
  write_reg(RegKaCtrl, 32'h8000_0003);
  bad = small_param();
  bad.omega = 0;
  for (c = 0; c < Contexts; c++) begin
    setup_ctx(c, 2 + int'($urandom_range(6)), 2 + int'($urandom_range(6)));
    put_param(region(c) + ParamOffset, small_param());
    put_param(region(c) + ParamOffset + ParamBytes, bad);
    outstanding[c] = 0;
  end
  u_seq.run_cycles = 25;

  for (int step = 0; step < 160; step++) begin
    c = int'($urandom_range(Contexts - 1));
    if (outstanding[c] < desc_size_tb[c] - 1) begin
      kind = int'($urandom_range(6));
      d = make_desc(c, opcodes[kind%3], flags[kind%3], 32'h7A00_0000 + 32'(step));
      e.status = StOk;
      e.supplied = 1'b0;
      if (kind == 6) begin
        // known-answer mode is enabled for contexts 0 and 1 only
        d.opcode = OpEncaps;
        d.flags = 8'h29;
        e.supplied = c < 2;
        e.status = (c < 2) ? StOk : StDesc;
      end else if (kind == 3) begin
        d.opcode = 8'h09;
        e.status = StDesc;
      end else if (kind == 4) begin
        d.addr[1] = region(c) + ParamOffset + ParamBytes;
        e.status  = StParam;
      end else if (kind == 5) begin
        d.addr[2] = region(c) + RegionBytes - 8;
        e.status  = StWindow;
      end
      e.tag = d.tag;
      e.opcode = d.opcode;
      e.index = tail_tb[c];
      pending[c].push_back(e);
      outstanding[c]++;
      submit(c, d);
    end

    // records are taken at random moments, so full rings and skips happen
    c = int'($urandom_range(Contexts - 1));
    if ($urandom_range(2) != 0) begin
      int held;
      held = pending[c].size();
      drain_records(c, pending[c], 1'b1);
      outstanding[c] -= held - pending[c].size();
    end
  end

  guard = 0;
  while ((pending[0].size() + pending[1].size() + pending[2].size() + pending[3].size()) != 0) begin
    for (c = 0; c < Contexts; c++) begin
      int held;
      held = pending[c].size();
      drain_records(c, pending[c], 1'b1);
      outstanding[c] -= held - pending[c].size();
    end
    guard++;
    if (guard > 2000) $fatal(1, "random traffic: records missing");
  end
  wait_idle();
  for (c = 0; c < Contexts; c++) begin
    check_reg(ctx_reg(c, CtxDescHead), 32'(tail_tb[c]));
    check_reg(ctx_reg(c, CtxCplTail), 32'(cpl_read_tb[c]));
  end
  u_seq.run_cycles = 40;
endtask

// abort and alarm while a host request waits for the engine or for its data
task automatic test_withdrawals();
  int c, fetched, first, index;
  desc_t d;
  c = 14;
  setup_ctx(c, 8, 8);
  put_param(region(c) + ParamOffset, small_param());
  index = tail_tb[c];

  // parameter read not yet accepted, abort then alarm
  for (int kind = 0; kind < 2; kind++) begin
    u_dma.ready_pct = 100;
    fetched = commands();
    first = starts();
    d = make_desc(c, OpKeygen, 8'h00, 32'hB0B0_0000 + 32'(kind));
    submit(c, d);
    wait_command(1'b0, region(c) + DescOffset + 32'(DescBytes * index), fetched);
    u_dma.ready_pct = 0;
    wait_cycles(60);
    if (kind == 0) begin
      write_reg(ctx_reg(c, CtxCtrl), 32'h2);
    end else begin
      alarm <= 1'b1;
      wait_cycles(6);
      alarm <= 1'b0;
    end
    wait_cycles(10);
    u_dma.ready_pct = 70;
    wait_record(c);
    check_record(c, kind == 0 ? StAbort : StAlarm, d.tag, d.opcode, index);
    index = ring_step(index, 8);
    expect_no_start("no start after a withdrawn parameter read", first);
    for (int i = fetched; i < u_dma.log_q.size(); i++) begin
      if (u_dma.log_q[i].addr == region(c) + ParamOffset) begin
        errors++;
        $error("withdrawn parameter read was issued");
      end
    end
    write_reg(RegAlarmClear, 32'h1);
    write_reg(ctx_reg(c, CtxCtrl), 32'h1);
  end

  // record write not yet accepted, then accepted but its data held, alarm each time
  for (int kind = 0; kind < 2; kind++) begin
    u_dma.ready_pct = 100;
    fetched = commands();
    d = make_desc(c, 8'h00, 8'h00, 32'hB0B0_0010 + 32'(kind));
    submit(c, d);
    wait_command(1'b0, region(c) + DescOffset + 32'(DescBytes * index), fetched);
    if (kind == 0) begin
      u_dma.ready_pct = 0;
    end else begin
      wait_command(1'b1, region(c) + CplOffset + 32'(CplBytes * cpl_read_tb[c]), fetched);
      u_dma.data_pct = 0;
    end
    wait_cycles(60);
    alarm <= 1'b1;
    wait_cycles(6);
    alarm <= 1'b0;
    wait_cycles(10);
    u_dma.ready_pct = 70;
    u_dma.data_pct  = 80;
    wait_record(c);
    check_record(c, StAlarm, d.tag, d.opcode, index);
    index = ring_step(index, 8);
    write_reg(RegAlarmClear, 32'h1);
  end
  check_reg(ctx_reg(c, CtxCplTail), 32'(cpl_read_tb[c]));
  check_reg(ctx_reg(c, CtxCtrl), 32'h1);
endtask

// known-answer descriptors: commands after a check that failed reach the descriptor and record only
task automatic expect_only_ring_access(input string what, input int c, input int after);
  logic [31:0] first, stop;
  first = region(c) + DescOffset;
  stop  = region(c) + ParamOffset;
  for (int i = after; i < u_dma.log_q.size(); i++) begin
    checks++;
    if (u_dma.log_q[i].addr < first || u_dma.log_q[i].addr >= stop) begin
      errors++;
      $error("%s: command at %h", what, u_dma.log_q[i].addr);
    end
  end
endtask

task automatic test_supplied_desc();
  int c, other, first, fetched, index, slot;
  desc_t  d;
  param_t p;
  c = 15;
  other = 14;
  setup_ctx(c, 32, 32);
  p = small_param();
  put_param(region(c) + ParamOffset, p);
  index = 0;
  write_reg(RegKaCtrl, 32'h0);

  // known-answer mode off
  first = starts();
  fetched = commands();
  d = make_desc(c, OpKeygen, 8'h20, 32'h5A00_0000);
  submit(c, d);
  expect_job(c, d, StDesc, index++);
  expect_only_ring_access("supplied with the mode off", c, fetched);
  expect_no_start("no start with the mode off", first);

  // enabled for this context
  write_reg(RegKaCtrl, 32'h0000_8000);
  d = make_desc(c, OpKeygen, 8'h20, 32'h5A00_0001);
  submit(c, d);
  expect_job(c, d, StOk, index++, 1'b1);
  check_start(first, c, d, p, d.flags);
  d = make_desc(c, OpEncaps, 8'h29, 32'h5A00_0002);
  submit(c, d);
  expect_job(c, d, StOk, index++, 1'b1);
  check_start(first + 1, c, d, p, d.flags);

  // decapsulation never takes supplied inputs, and other descriptor errors keep the mark clear
  first = starts();
  fetched = commands();
  d = make_desc(c, OpDecaps, 8'h30, 32'h5A00_0003);
  submit(c, d);
  expect_job(c, d, StDesc, index++);
  d = make_desc(c, OpKeygen, 8'h23, 32'h5A00_0004);
  submit(c, d);
  expect_job(c, d, StDesc, index++);
  d = make_desc(c, OpEncaps, 8'h20, 32'h5A00_0005);
  submit(c, d);
  expect_job(c, d, StDesc, index++);
  d = make_desc(c, OpEncaps, 8'h28, 32'h5A00_0006);
  d.addr[8] = d.addr[8] + 2;
  submit(c, d);
  expect_job(c, d, StDesc, index++);
  expect_only_ring_access("supplied descriptor errors", c, fetched);
  expect_no_start("no start after supplied descriptor errors", first);

  // plain descriptors do not depend on the mode
  write_reg(RegKaCtrl, 32'h0);
  d = make_desc(c, OpEncaps, 8'h08, 32'h5A00_0007);
  submit(c, d);
  expect_job(c, d, StOk, index++);
  check_start(first, c, d, p, d.flags);

  // only the job's own context bit counts
  setup_ctx(other, 8, 8);
  put_param(region(other) + ParamOffset, p);
  write_reg(RegKaCtrl, 32'h0000_4000);
  first = starts();
  d = make_desc(c, OpKeygen, 8'h20, 32'h5A00_0008);
  submit(c, d);
  expect_job(c, d, StDesc, index++);
  d = make_desc(other, OpKeygen, 8'h20, 32'h5A00_0009);
  slot = tail_tb[other];
  submit(other, d);
  expect_job(other, d, StOk, slot, 1'b1);
  check_start(first, other, d, p, d.flags);
  write_reg(ctx_reg(other, CtxCtrl), 32'h0);

  // the value at the check counts, not the one at the doorbell
  for (int kind = 0; kind < 2; kind++) begin
    wait_idle();
    u_seq.hold = 1'b1;
    write_reg(RegKaCtrl, kind == 0 ? 32'h0 : 32'h0000_8000);
    d = make_desc(c, OpKeygen, 8'h20, 32'h5A00_0010 + 32'(kind));
    submit(c, d);
    wait_cycles(30);
    write_reg(RegKaCtrl, kind == 0 ? 32'h0000_8000 : 32'h0);
    u_seq.hold = 1'b0;
    expect_job(c, d, kind == 0 ? StOk : StDesc, index++, kind == 0);
  end

  // a write that lands while the descriptor is fetched
  u_dma.extra_latency = 40;
  for (int kind = 0; kind < 2; kind++) begin
    write_reg(RegKaCtrl, kind == 0 ? 32'h0 : 32'h0000_8000);
    fetched = commands();
    d = make_desc(c, OpKeygen, 8'h20, 32'h5A00_0020 + 32'(kind));
    submit(c, d);
    wait_command(1'b0, region(c) + DescOffset + 32'(DescBytes * index), fetched);
    write_reg(RegKaCtrl, kind == 0 ? 32'h0000_8000 : 32'h0);
    expect_job(c, d, kind == 0 ? StOk : StDesc, index++, kind == 0);
  end
  u_dma.extra_latency = 0;

  // the mark stays whatever ends a job that passed the check
  write_reg(RegKaCtrl, 32'h0000_8000);
  d = make_desc(c, OpKeygen, 8'h20, 32'h5A00_0030);
  d.addr[1] = region(c) + RegionBytes - 64;
  submit(c, d);
  expect_job(c, d, StWindow, index++, 1'b1);
  p.omega = 0;
  put_param(region(c) + ParamOffset + ParamBytes, p);
  p.omega = 66;
  d = make_desc(c, OpKeygen, 8'h20, 32'h5A00_0031);
  d.addr[1] = region(c) + ParamOffset + ParamBytes;
  submit(c, d);
  expect_job(c, d, StParam, index++, 1'b1);
  u_seq.result = StEntropy;
  d = make_desc(c, OpEncaps, 8'h30, 32'h5A00_0032);
  submit(c, d);
  expect_job(c, d, StEntropy, index++, 1'b1);
  u_seq.result = StOk;

  // clearing the enable during the run changes nothing for the running job
  u_seq.run_cycles = 400;
  first = starts();
  d = make_desc(c, OpKeygen, 8'h20, 32'h5A00_0040);
  submit(c, d);
  wait_starts(first + 1);
  write_reg(RegKaCtrl, 32'h0000_0000, 4'b0011);
  expect_job(c, d, StOk, index++, 1'b1);
  write_reg(RegKaCtrl, 32'h0000_8000);

  // aborted in the sequencer
  first = starts();
  d = make_desc(c, OpEncaps, 8'h28, 32'h5A00_0050);
  submit(c, d);
  wait_starts(first + 1);
  wait_cycles(20);
  write_reg(ctx_reg(c, CtxCtrl), 32'h2);
  expect_job(c, d, StAbort, index++, 1'b1);
  u_seq.run_cycles = 40;
  write_reg(ctx_reg(c, CtxCtrl), 32'h1);

  // bus error on the descriptor fetch, nothing of it is trusted
  u_dma.bus_err_lo = region(c) + DescOffset + 32'(DescBytes * index) + 64;
  u_dma.bus_err_hi = u_dma.bus_err_lo + 8;
  d = make_desc(c, OpKeygen, 8'h20, 32'h5A00_0060);
  submit(c, d);
  wait_record(c);
  check_record(c, StBus, 32'h0, 8'h00, index++);
  u_dma.bus_err_lo = '1;
  u_dma.bus_err_hi = '1;
  write_reg(RegKaCtrl, 32'h0);
endtask

// the conformant parameter blocks, with the generator of the standard's Reed-Solomon code
function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
  logic [7:0] product, shifted;
  product = '0;
  shifted = a;
  for (int i = 0; i < 8; i++) begin
    if (b[i]) product ^= shifted;
    shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1D : 8'h00);
  end
  return product;
endfunction

function automatic param_t std_param(input int level);
  param_t p;
  logic [7:0] gen[GenPolyBytes+1];
  logic [7:0] root;
  unique case (level)
    1: p = make_param(17669, 66, 75, 46, 16, 3);
    3: p = make_param(35851, 100, 114, 56, 24, 5);
    default: p = make_param(57637, 131, 149, 90, 32, 5);
  endcase
  for (int j = 0; j <= GenPolyBytes; j++) gen[j] = (j == 0) ? 8'h01 : 8'h00;
  root = 8'h01;
  for (int i = 1; i <= 2 * p.delta; i++) begin
    root = gf_mul(root, 8'h02);
    for (int j = i; j >= 1; j--) gen[j] = gen[j-1] ^ gf_mul(gen[j], root);
    gen[0] = gf_mul(gen[0], root);
  end
  for (int j = 0; j < GenPolyBytes; j++) p.gen[j] = (j < 2 * p.delta) ? gen[j] : 8'h00;
  p.sigma_bytes = (level == 1) ? 16 : (level == 3) ? 24 : 32;
  p.off_seed_kem = 32 + p.sigma_bytes;
  p.dk_bytes = 64 + p.sigma_bytes;
  p.hash_sha3 = 5'h0F;
  p.hash_rate72 = 5'h05;
  p.ks_std = 1'b1;
  p.fw_be = 1'b1;
  p.fw_chunk = 1'b1;
  p.fwr_pad = 1'b1;
  return p;
endfunction

// the fields of the second release, the sigma length and its place in dk
task automatic test_supplied_param();
  int c, first, index;
  desc_t d;
  param_t p, good;
  logic [31:0] addr;
  logic want_ok;
  logic [7:0] flags;
  logic [63:0] low_gen;
  c = 15;
  write_reg(RegKaCtrl, 32'h0000_8000);
  index = tail_tb[c];

  // the generator of HQC-1 as published, low degree first
  good  = std_param(1);
  for (int j = 0; j < 8; j++) low_gen[8*(7-j)+:8] = good.gen[j];
  expect_eq("HQC-1 generator", low_gen, 64'h5945_9974_B075_6F4B);

  for (int kind = 0; kind < 22; kind++) begin
    good = std_param(1);
    p = good;
    want_ok = 1'b0;
    flags = (kind % 2 == 0) ? 8'h20 : 8'h00;
    unique case (kind)
      0:  want_ok = 1'b1;
      1: begin
        p = std_param(3);
        want_ok = 1'b1;
      end
      2: begin
        p = std_param(5);
        want_ok = 1'b1;
      end
      // reserved bits next to the new fields
      3:  p.extra[2] = 64'h0000_4000_0000_0000;
      4:  p.extra[2] = 64'h0000_8000_0000_0000;
      5:  p.extra[2] = 64'h0010_0000_0000_0000;
      6:  p.extra[2] = 64'h8000_0000_0000_0000;
      7:  p.extra[3] = 64'h0000_2000_0000_0000;
      8:  p.extra[3] = 64'h0000_8000_0000_0000;
      9:  p.extra[3] = 64'h0020_0000_0000_0000;
      10: p.extra[3] = 64'h8000_0000_0000_0000;
      // sigma longer than 32 bytes, with room in dk
      11: begin
        p.sigma_bytes = 33;
        p.off_seed_kem = 65;
        p.dk_bytes = 97;
      end
      12: begin
        p.sigma_bytes = 63;
        p.off_seed_kem = 95;
        p.dk_bytes = 127;
      end
      13: begin
        p.sigma_bytes = 32;
        p.off_seed_kem = 64;
        p.dk_bytes = 96;
        want_ok = 1'b1;
      end
      // 0 stands for seed_bytes, which no longer fits before seed_KEM
      14: p.sigma_bytes = 0;
      15: p.sigma_bytes = 17;
      // sigma last in dk, at the buffer end and past it
      16: begin
        p.off_seed_kem = 32;
        p.off_sigma = 64;
        want_ok = 1'b1;
      end
      17: begin
        p.off_seed_kem = 32;
        p.off_sigma = 65;
      end
      // short seeds with sigma at its default and with its own length
      18: begin
        p = small_param();
        p.seed_bytes = 16;
        p.off_s = 16;
        p.ek_bytes = p.ek_bytes - 16;
        p.off_sigma = 16;
        p.off_seed_kem = 32;
        p.dk_bytes = 48;
        want_ok = 1'b1;
      end
      19: begin
        p = small_param();
        p.seed_bytes = 16;
        p.sigma_bytes = 32;
        p.off_sigma = 16;
        p.off_seed_kem = 48;
        p.dk_bytes = 64;
        want_ok = 1'b1;
      end
      20: begin
        p = small_param();
        p.seed_bytes = 16;
        p.sigma_bytes = 32;
        p.off_sigma = 16;
        p.off_seed_kem = 40;
        p.dk_bytes = 64;
      end
      default: begin
        p = small_param();
        p.hash_sha3 = 5'h15;
        p.hash_rate72 = 5'h0A;
        p.fw_chunk = 1'b1;
        want_ok = 1'b1;
      end
    endcase
    addr = region(c) + ParamOffset + 32'(ParamBytes * (kind + 4));
    put_param(addr, p);
    d = make_desc(c, OpKeygen, flags, 32'h5B00_0000 + 32'(kind));
    d.addr[1] = addr;
    first = starts();
    submit(c, d);
    wait_record(c);
    check_record(c, want_ok ? StOk : StParam, d.tag, d.opcode, index, 1'b1, flags[FlagSupplied]);
    if (want_ok) check_start(first, c, d, p, flags);
    else expect_no_start($sformatf("no start after parameter error %0d", kind), first);
    index = ring_step(index, desc_size_tb[c]);
  end
  write_reg(RegKaCtrl, 32'h0);
endtask

// the supplied buffers of an encapsulation, rounded up to whole words
task automatic test_supplied_window();
  int c, first, index;
  desc_t d;
  param_t p, odd;
  logic [31:0] top, addr;
  dpk_status_e want;
  logic supplied;
  c = 15;
  write_reg(RegKaCtrl, 32'h0000_8000);
  top = region(c) + RegionBytes;
  index = tail_tb[c];
  p = small_param();
  put_param(region(c) + ParamOffset, p);

  // k of 20 bytes and a salt of 13 take three and two words
  odd = make_param(17669, 66, 75, 46, 20, 3);
  odd.salt_bytes = 13;
  addr = region(c) + ParamOffset + ParamBytes;
  put_param(addr, odd);

  for (int kind = 0; kind < 20; kind++) begin
    d = make_desc(c, OpEncaps, 8'h28, 32'h5C00_0000 + 32'(kind));
    want = StWindow;
    supplied = 1'b1;
    if (kind >= 10 && kind < 16) d.addr[1] = addr;
    unique case (kind)
      0: begin
        d.addr[3] = top - 16;
        d.addr[4] = region(c);
        want = StOk;
      end
      1:  d.addr[3] = top - 8;
      2:  d.addr[4] = top - 8;
      3:  d.addr[3] = region(c) - 8;
      4:  d.addr[4] = 32'h0;
      5: begin
        d.addr[8] = top - 16;
        want = StOk;
      end
      6:  d.addr[8] = top - 8;
      7:  d.addr[8] = region(c) - 16;
      8: begin
        d.addr[3] = top - 16;
        d.addr[4] = top - 16;
        d.addr[8] = top - 16;
        want = StOk;
      end
      9: begin
        d.addr[6] = top - 24;
      end
      10: begin
        d.addr[3] = top - 24;
        d.addr[4] = top - 24;
        want = StOk;
      end
      11: d.addr[3] = top - 16;
      12: d.addr[4] = top - 16;
      13: begin
        d.addr[8] = top - 16;
        want = StOk;
      end
      14: d.addr[8] = top - 8;
      15: begin
        d.addr[8] = 32'hFFFF_FFF8;
      end
      // plain encapsulations and supplied key generations do not use them
      16: begin
        d.flags = 8'h08;
        d.addr[3] = top;
        d.addr[4] = 32'h0;
        d.addr[8] = top;
        want = StOk;
        supplied = 1'b0;
      end
      17: begin
        d.opcode = OpKeygen;
        d.flags = 8'h20;
        d.addr[8] = 32'h0;
        want = StOk;
      end
      18: begin
        d.opcode  = OpKeygen;
        d.flags   = 8'h20;
        d.addr[3] = top - 88;
      end
      default: begin
        d.opcode = OpKeygen;
        d.flags = 8'h20;
        d.addr[4] = top - 96;
        want = StOk;
      end
    endcase
    first = starts();
    submit(c, d);
    wait_record(c);
    check_record(c, want, d.tag, d.opcode, index, 1'b1, supplied);
    if (want == StOk) check_start(first, c, d, (kind >= 10 && kind < 16) ? odd : p, d.flags);
    else expect_no_start($sformatf("no start after supplied window error %0d", kind), first);
    index = ring_step(index, desc_size_tb[c]);
  end
  write_reg(RegKaCtrl, 32'h0);
endtask

// KA_CTRL fields, byte strobes and the lock, which only a reset opens
task automatic test_ka_ctrl();
  int c, other, first, slot;
  desc_t d;
  c = 15;
  other = 14;
  setup_ctx(other, 8, 8);
  put_param(region(other) + ParamOffset, small_param());

  write_reg(RegKaCtrl, 32'h0000_FFFF);
  check_reg(RegKaCtrl, 32'h0000_FFFF);
  write_reg(RegKaCtrl, 32'h1234_5678, 4'b0001);
  check_reg(RegKaCtrl, 32'h0000_FF78);
  write_reg(RegKaCtrl, 32'h1234_5678, 4'b0010);
  check_reg(RegKaCtrl, 32'h0000_5678);
  write_reg(RegKaCtrl, 32'hFFFF_0000, 4'b0100);
  check_reg(RegKaCtrl, 32'h0000_5678);
  write_reg(RegKaCtrl, 32'h8000_0000, 4'b0111);
  check_reg(RegKaCtrl, 32'h0000_0000);
  write_reg(RegKaCtrl, 32'h7FFF_AAAA);
  check_reg(RegKaCtrl, 32'h0000_AAAA);
  write_reg(RegKaCtrl, 32'h7FFF_0000, 4'b1000);
  check_reg(RegKaCtrl, 32'h0000_AAAA);

  // locked while a supplied job runs, the job keeps its mark
  u_seq.run_cycles = 400;
  first = starts();
  d = make_desc(c, OpEncaps, 8'h30, 32'h5D00_0000);
  slot = tail_tb[c];
  submit(c, d);
  wait_starts(first + 1);
  write_reg(RegKaCtrl, 32'h8000_4000);
  check_reg(RegKaCtrl, 32'h8000_4000);
  expect_job(c, d, StOk, slot, 1'b1);
  u_seq.run_cycles = 40;

  // locked writes are answered and ignored
  write_reg(RegKaCtrl, 32'h0000_8000);
  write_reg(RegKaCtrl, 32'h0000_0000, 4'b1000);
  write_reg(RegKaCtrl, 32'hFFFF_FFFF, 4'b0011);
  check_reg(RegKaCtrl, 32'h8000_4000);

  // the lock byte alone sets the lock and keeps the enable
  reset_dut(3);
  wait_idle();
  setup_ctx(c, 8, 8);
  setup_ctx(other, 8, 8);
  put_param(region(c) + ParamOffset, small_param());
  put_param(region(other) + ParamOffset, small_param());
  write_reg(RegKaCtrl, 32'h0000_4000);
  write_reg(RegKaCtrl, 32'h8000_8000, 4'b1000);
  check_reg(RegKaCtrl, 32'h8000_4000);
  write_reg(RegKaCtrl, 32'h0000_8000, 4'b0010);
  check_reg(RegKaCtrl, 32'h8000_4000);

  // the frozen enable still gates the mode
  d = make_desc(c, OpEncaps, 8'h30, 32'h5D00_0001);
  submit(c, d);
  expect_job(c, d, StDesc, 0);
  d = make_desc(other, OpEncaps, 8'h30, 32'h5D00_0002);
  submit(other, d);
  expect_job(other, d, StOk, 0, 1'b1);
  check_reg(RegKaCtrl, 32'h8000_4000);

  // reset opens the lock
  reset_dut(3);
  wait_idle();
  check_reg(RegKaCtrl, 32'h0);
  write_reg(RegKaCtrl, 32'h0000_0101, 4'b0001);
  check_reg(RegKaCtrl, 32'h0000_0001);
  write_reg(RegKaCtrl, 32'h0);
  check_reg(RegKaCtrl, 32'h0);
endtask

// key delivery against the descriptor: a miscount turns OK into KEY and leaves other statuses
typedef struct {
  logic [7:0]  opcode;
  logic [7:0]  flags;
  int          mem[2];
  int          port[2];
  dpk_status_e want;
  string       what;
} key_case_t;

task automatic set_delivery(input int mem0, input int mem1, input int port0, input int port1);
  u_seq.mem_bytes  = '{mem0, mem1};
  u_seq.port_beats = '{port0, port1};
endtask

task automatic check_delivery(input string what, input desc_t d);
  int kem;
  kem = int'(d.opcode == OpEncaps || d.opcode == OpDecaps);
  for (int s = 0; s < 2; s++) begin
    expect_eq($sformatf("%s: share %0d key bytes given", what, s), 64'(u_seq.mem_given[s]),
              64'(u_seq.mem_bytes[s] >= 0 ? u_seq.mem_bytes[s] : 32 * kem * int'(d.flags[FlagKeyMem])));
    expect_eq($sformatf("%s: share %0d port beats given", what, s), 64'(u_seq.port_given[s]),
              64'(u_seq.port_beats[s] >= 0 ? u_seq.port_beats[s] : kem * int'(d.flags[FlagKeyPort])));
  end
endtask

task automatic test_key_status();
  int c, index, first;
  desc_t d;
  key_case_t cases[$];
  c = 2;
  reset_dut(3);
  wait_idle();
  setup_ctx(c, 64, 64, 1'b1);
  put_param(region(c) + ParamOffset, small_param());
  u_seq.run_cycles = 80;
  index = 0;

  cases = '{
      '{OpEncaps, 8'h18, '{-1, -1}, '{-1, -1}, StOk, "both deliveries as asked"},
      '{OpDecaps, 8'h0C, '{32, 32}, '{0, 0}, StOk, "key memory as asked"},
      '{OpDecaps, 8'h11, '{0, 0}, '{1, 1}, StOk, "key port as asked"},
      '{OpEncaps, 8'h08, '{32, 24}, '{-1, -1}, StKey, "share 1 short"},
      '{OpEncaps, 8'h18, '{31, 32}, '{-1, -1}, StKey, "share 0 a byte short"},
      '{OpDecaps, 8'h08, '{32, 0}, '{-1, -1}, StKey, "share 1 missing"},
      '{OpEncaps, 8'h08, '{64, 0}, '{-1, -1}, StKey, "both writes to share 0"},
      '{OpDecaps, 8'h08, '{64, 32}, '{-1, -1}, StKey, "share 0 twice"},
      '{OpEncaps, 8'h08, '{33, 32}, '{-1, -1}, StKey, "share 0 a byte over"},
      '{OpDecaps, 8'h18, '{32, 40}, '{-1, -1}, StKey, "share 1 a word over"},
      '{OpEncaps, 8'h08, '{160, 32}, '{-1, -1}, StKey, "share 0 five times"},
      '{OpDecaps, 8'h10, '{-1, -1}, '{1, 0}, StKey, "port share 1 missing"},
      '{OpEncaps, 8'h10, '{-1, -1}, '{0, 0}, StKey, "no port beat"},
      '{OpDecaps, 8'h18, '{-1, -1}, '{2, 1}, StKey, "port share 0 twice"},
      '{OpEncaps, 8'h10, '{-1, -1}, '{2, 0}, StKey, "both port beats in share 0"},
      '{OpDecaps, 8'h10, '{-1, -1}, '{1, 5}, StKey, "port share 1 five times"},
      '{OpEncaps, 8'h10, '{32, 32}, '{-1, -1}, StKey, "key memory not asked"},
      '{OpDecaps, 8'h10, '{0, 8}, '{-1, -1}, StKey, "a word to memory not asked"},
      '{OpEncaps, 8'h08, '{-1, -1}, '{1, 1}, StKey, "key port not asked"},
      '{OpDecaps, 8'h08, '{-1, -1}, '{0, 1}, StKey, "a port beat not asked"},
      '{OpKeygen, 8'h00, '{32, 32}, '{0, 0}, StKey, "key memory in key generation"},
      '{OpKeygen, 8'h00, '{0, 0}, '{1, 1}, StKey, "key port in key generation"},
      '{OpKeygen, 8'h00, '{-1, -1}, '{-1, -1}, StOk, "key generation"},
      '{OpEncaps, 8'h18, '{-1, -1}, '{-1, -1}, StOk, "as asked after a miscount"}
  };

  foreach (cases[i]) begin
    first = starts();
    set_delivery(cases[i].mem[0], cases[i].mem[1], cases[i].port[0], cases[i].port[1]);
    d = make_desc(c, cases[i].opcode, cases[i].flags, 32'h4B00_0000 + 32'(i));
    submit(c, d);
    expect_job(c, d, cases[i].want, index);
    check_delivery(cases[i].what, d);
    check_start(first, c, d, small_param(), cases[i].flags);
    index++;

    // LAST_STATUS, IRQ.DONE and ENABLE as for any record
    check_reg(ctx_reg(c, CtxStatus), {16'b0, cases[i].want, 8'h00});
    check_reg(ctx_reg(c, CtxIrq), 32'h1);
    expect_eq($sformatf("%s: irq", cases[i].what), 64'(irq), 64'd1);
    write_reg(ctx_reg(c, CtxIrq), 32'h1);
    check_reg(ctx_reg(c, CtxCtrl), 32'h5);
  end
  set_delivery(-1, -1, -1, -1);

  // key bytes after the done count for neither that job nor the next
  u_seq.stray_bytes = 32;
  for (int i = 0; i < 2; i++) begin
    d = make_desc(c, OpDecaps, 8'h18, 32'h4B00_0100 + 32'(i));
    submit(c, d);
    expect_job(c, d, StOk, index);
    index++;
  end
  u_seq.stray_bytes = 0;

  // the sequencer's errors win over a miscount
  for (int i = 0; i < 2; i++) begin
    dpk_status_e result;
    result = (i == 0) ? StEntropy : StBus;
    u_seq.result = result;
    set_delivery(24, 32, 1, 0);
    d = make_desc(c, OpEncaps, 8'h18, 32'h4B00_0200 + 32'(i));
    submit(c, d);
    expect_job(c, d, result, index);
    check_delivery("miscount under a sequencer error", d);
    check_reg(ctx_reg(c, CtxStatus), {16'b0, result, 8'h00});
    index++;
  end
  u_seq.result = StOk;

  // an abort after a miscounted delivery, and one after a good delivery
  u_seq.run_cycles = 2000;
  for (int i = 0; i < 2; i++) begin
    int guard;
    first = starts();
    if (i == 0) set_delivery(32, 64, 2, 1);
    else set_delivery(-1, -1, -1, -1);
    d = make_desc(c, OpDecaps, 8'h18, 32'h4B00_0300 + 32'(i));
    submit(c, d);
    wait_starts(first + 1);
    guard = 0;
    while (u_seq.mem_given[0] + u_seq.mem_given[1] < ((i == 0) ? 96 : 64) ||
           u_seq.port_given[0] + u_seq.port_given[1] < ((i == 0) ? 3 : 2)) begin
      @(posedge clk);
      guard++;
      if (guard > Timeout) $fatal(1, "key delivery before the abort never ended");
    end
    write_reg(ctx_reg(c, CtxCtrl), 32'h6);
    expect_job(c, d, StAbort, index);
    check_reg(ctx_reg(c, CtxStatus), {16'b0, StAbort, 8'h00});
    write_reg(ctx_reg(c, CtxIrq), 32'h3);
    write_reg(ctx_reg(c, CtxCtrl), 32'h5);
    index++;
  end

  // an alarm after a miscounted delivery
  first = starts();
  set_delivery(32, 32, 0, 1);
  d = make_desc(c, OpEncaps, 8'h18, 32'h4B00_0400);
  submit(c, d);
  wait_starts(first + 1);
  wait_cycles(200);
  check_delivery("miscount before an alarm", d);
  alarm <= 1'b1;
  wait_cycles(60);
  alarm <= 1'b0;
  expect_job(c, d, StAlarm, index);
  index++;
  write_reg(RegAlarmClear, 32'h1);
  check_alarm_status(1'b0, 1'b0);
  set_delivery(-1, -1, -1, -1);
  u_seq.run_cycles = 40;

  d = make_desc(c, OpEncaps, 8'h18, 32'h4B00_0500);
  submit(c, d);
  expect_job(c, d, StOk, index);
endtask
