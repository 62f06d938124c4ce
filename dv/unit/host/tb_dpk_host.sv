module tb_dpk_host;
  import dpk_pkg::*;
  import dpk_host_pkg::*;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam int unsigned Timeout = 20000;

  // clock and reset
  logic clk;
  logic rst_n = 1'b0;
  logic alarm = 1'b0;
  logic clk_run = 1'b1;

  initial clk = 1'b0;
  always #5 if (clk_run) clk = !clk;

  // dut
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [11:0] awaddr, araddr;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic irq, rst_sync_n, alarm_sync;
  logic cmd_valid, cmd_ready, dma_done, rd_ready, wr_ready, owner;
  logic [1:0] dma_err;
  dpk_dma_cmd_t cmd;
  dpk_strm_t rd_strm, wr_strm;
  dpk_window_t window;
  logic seq_start, seq_abort, seq_done, seq_ready;
  dpk_desc_t seq_desc;
  dpk_param_t seq_param;
  logic [CtxW-1:0] seq_ctx;
  dpk_status_e seq_status;
  dpk_prng_cfg_t prng_cfg;
  logic [StrbW-1:0] key_strb;
  logic key_share, port_give, port_share;

  dpk_host u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .alarm_i             (alarm),
      .s_axil_awvalid_i    (awvalid),
      .s_axil_awready_o    (awready),
      .s_axil_awaddr_i     (awaddr),
      .s_axil_awprot_i     (3'b000),
      .s_axil_wvalid_i     (wvalid),
      .s_axil_wready_o     (wready),
      .s_axil_wdata_i      (wdata),
      .s_axil_wstrb_i      (wstrb),
      .s_axil_bvalid_o     (bvalid),
      .s_axil_bready_i     (bready),
      .s_axil_bresp_o      (bresp),
      .s_axil_arvalid_i    (arvalid),
      .s_axil_arready_o    (arready),
      .s_axil_araddr_i     (araddr),
      .s_axil_arprot_i     (3'b000),
      .s_axil_rvalid_o     (rvalid),
      .s_axil_rready_i     (rready),
      .s_axil_rdata_o      (rdata),
      .s_axil_rresp_o      (rresp),
      .irq_o               (irq),
      .host_all_rst_n_o    (rst_sync_n),
      .host_all_alarm_o    (alarm_sync),
      .host_dma_cmd_valid_o(cmd_valid),
      .host_dma_cmd_o      (cmd),
      .dma_host_cmd_ready_i(cmd_ready),
      .dma_host_done_i     (dma_done),
      .dma_host_err_i      (dma_err),
      .dma_host_strm_i     (rd_strm),
      .host_dma_ready_o    (rd_ready),
      .host_dma_strm_o     (wr_strm),
      .dma_host_ready_i    (wr_ready),
      .host_dma_window_o   (window),
      .host_dma_owner_o    (owner),
      .host_seq_start_o    (seq_start),
      .host_seq_desc_o     (seq_desc),
      .host_seq_param_o    (seq_param),
      .host_seq_ctx_o      (seq_ctx),
      .host_seq_abort_o    (seq_abort),
      .seq_host_done_i     (seq_done),
      .seq_host_status_i   (seq_status),
      .seq_host_ready_i    (seq_ready),
      .dma_host_key_strb_i (key_strb),
      .dma_host_key_share_i(key_share),
      .key_host_give_i     (port_give),
      .key_host_share_i    (port_share),
      .host_prng_cfg_o     (prng_cfg)
  );

  dpk_host_tb_dma u_dma (
      .clk_i      (clk),
      .rst_ni     (rst_sync_n),
      .alarm_i    (alarm_sync),
      .owner_i    (owner),
      .cmd_valid_i(cmd_valid),
      .cmd_i      (cmd),
      .cmd_ready_o(cmd_ready),
      .done_o     (dma_done),
      .err_o      (dma_err),
      .window_i   (window),
      .rd_strm_o  (rd_strm),
      .rd_ready_i (rd_ready),
      .wr_strm_i  (wr_strm),
      .wr_ready_o (wr_ready)
  );

  dpk_host_tb_seq u_seq (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .alarm_i     (alarm_sync),
      .start_i     (seq_start),
      .desc_i      (seq_desc),
      .param_i     (seq_param),
      .ctx_i       (seq_ctx),
      .abort_i     (seq_abort),
      .done_o      (seq_done),
      .status_o    (seq_status),
      .ready_o     (seq_ready),
      .key_strb_o  (key_strb),
      .key_share_o (key_share),
      .port_give_o (port_give),
      .port_share_o(port_share)
  );

  // bookkeeping
  int errors = 0;
  int checks = 0;

  task automatic expect_eq(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %h, expected %h", what, got, want);
    end
  endtask

  // axi4-lite driver, driven after the rising edge and sampled on the next one
  task automatic axil_idle();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    awaddr  <= '0;
    araddr  <= '0;
    wdata   <= '0;
    wstrb   <= '0;
  endtask

  task automatic send_aw(input logic [11:0] addr, input int delay);
    repeat (delay) @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= addr;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int delay);
    repeat (delay) @(posedge clk);
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
  endtask

  // order 0 sends address and data together, 1 address first, 2 data first
  task automatic write_resp(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input int order, output logic [1:0] resp);
    int guard;
    fork
      send_aw(addr, order == 2 ? 3 : 0);
      send_w(data, strb, order == 1 ? 3 : 0);
    join
    bready <= 1'b1;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      if (guard > Timeout) $fatal(1, "no write response at %h", addr);
    end while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input logic [1:0] want = Okay);
    logic [1:0] resp;
    write_resp(addr, data, strb, int'($urandom_range(2)), resp);
    expect_eq($sformatf("bresp %h", addr), 64'(resp), 64'(want));
  endtask

  task automatic read_resp(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int guard;
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      if (guard > Timeout) $fatal(1, "no read response at %h", addr);
    end while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    expect_eq($sformatf("rresp %h", addr), 64'(resp), 64'(Okay));
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    read_reg(addr, data);
    expect_eq($sformatf("register %h", addr), 64'(data), 64'(want));
  endtask

  function automatic logic [11:0] ctx_reg(input int c, input logic [5:0] offset);
    return RegCtxBase + 12'(CtxStride * c) + 12'(offset);
  endfunction

  // memory plan per context
  function automatic logic [31:0] region(input int c);
    return 32'h0010_0000 + 32'h0001_0000 * 32'(c);
  endfunction

  localparam logic [31:0] DescOffset = 32'h0000;
  localparam logic [31:0] CplOffset = 32'h1000;
  localparam logic [31:0] ParamOffset = 32'h2000;
  localparam logic [31:0] EkOffset = 32'h3000;
  localparam logic [31:0] Dk0Offset = 32'h4000;
  localparam logic [31:0] Dk1Offset = 32'h4100;
  localparam logic [31:0] CtOffset = 32'h5000;
  localparam logic [31:0] Key0Offset = 32'h7000;
  localparam logic [31:0] Key1Offset = 32'h7100;
  localparam logic [31:0] SuppOffset = 32'h7200;
  localparam logic [31:0] RegionBytes = 32'h0001_0000;

  int desc_size_tb[NumCtx];
  int cpl_size_tb[NumCtx];
  int tail_tb[NumCtx];
  int cpl_read_tb[NumCtx];

  function automatic int ring_step(input int index, input int size);
    return (index + 1 >= size) ? 0 : index + 1;
  endfunction

  task automatic setup_ctx(input int c, input int desc_size, input int cpl_size,
                           input logic irq_en = 1'b0);
    write_reg(ctx_reg(c, CtxDescBase), region(c) + DescOffset);
    write_reg(ctx_reg(c, CtxDescSize), 32'(desc_size));
    write_reg(ctx_reg(c, CtxCplBase), region(c) + CplOffset);
    write_reg(ctx_reg(c, CtxCplSize), 32'(cpl_size));
    write_reg(ctx_reg(c, CtxWinBase), region(c));
    write_reg(ctx_reg(c, CtxWinEnd), region(c) + RegionBytes);
    write_reg(ctx_reg(c, CtxCtrl), {29'b0, irq_en, 1'b0, 1'b1});
    desc_size_tb[c] = desc_size;
    cpl_size_tb[c]  = cpl_size;
  endtask

  // parameter block
  typedef struct {
    int unsigned n;
    int unsigned omega;
    int unsigned omega_r;
    int unsigned l;
    int unsigned n_mu;
    int unsigned threshold;
    int unsigned n1;
    int unsigned k;
    int unsigned delta;
    int unsigned dup;
    logic [7:0]  field_poly;
    logic [7:0]  gen[GenPolyBytes];
    logic [15:0] order_h;
    logic [15:0] order_g;
    logic [15:0] order_j;
    logic        dom_first_i;
    logic        dom_first_xof;
    int unsigned seed_bytes;
    int unsigned sigma_bytes;
    int unsigned salt_bytes;
    int unsigned off_seed_ek;
    int unsigned off_s;
    int unsigned ek_bytes;
    int unsigned off_seed_dk;
    int unsigned off_sigma;
    int unsigned off_seed_kem;
    int unsigned dk_bytes;
    int unsigned off_u;
    int unsigned off_v;
    int unsigned off_salt;
    int unsigned ct_bytes;
    logic [4:0]  hash_sha3;
    logic [4:0]  hash_rate72;
    logic        ks_std;
    logic        fw_be;
    logic        fw_chunk;
    logic        fwr_pad;
    logic [63:0] extra[ParamWords];
  } param_t;

  // the default layout: fields back to back, every domain byte last
  function automatic void default_layout(inout param_t p);
    int unsigned vector_bytes;
    vector_bytes = (p.n + 7) / 8;
    p.order_h = 16'h0008;
    p.order_g = 16'h0088;
    p.order_j = 16'h4688;
    p.dom_first_i = 1'b0;
    p.dom_first_xof = 1'b0;
    p.seed_bytes = 32;
    p.sigma_bytes = 0;
    p.salt_bytes = 16;
    p.off_seed_ek = 0;
    p.off_s = 32;
    p.ek_bytes = 32 + vector_bytes;
    p.off_seed_dk = 0;
    p.off_sigma = 32;
    p.off_seed_kem = 64;
    p.dk_bytes = 96;
    p.off_u = 0;
    p.off_v = vector_bytes;
    p.off_salt = vector_bytes + p.l / 8;
    p.ct_bytes = vector_bytes + p.l / 8 + 16;
  endfunction

  function automatic param_t make_param(input int unsigned n, input int unsigned omega,
                                        input int unsigned omega_r, input int unsigned n1,
                                        input int unsigned k, input int unsigned dup);
    param_t p;
    p.n = n;
    p.omega = omega;
    p.omega_r = omega_r;
    p.n1 = n1;
    p.k = k;
    p.delta = (n1 - k) / 2;
    p.dup = dup;
    p.l = n1 * 128 * dup;
    p.n_mu = (1 << 24) / n;
    p.threshold = p.n_mu * n;
    p.field_poly = 8'h1D;
    for (int j = 0; j < GenPolyBytes; j++) p.gen[j] = (j < 2 * p.delta) ? 8'(j * 7 + 3) : 8'h00;
    p.hash_sha3 = '0;
    p.hash_rate72 = '0;
    p.ks_std = 1'b0;
    p.fw_be = 1'b0;
    p.fw_chunk = 1'b0;
    p.fwr_pad = 1'b0;
    for (int w = 0; w < ParamWords; w++) p.extra[w] = '0;
    default_layout(p);
    return p;
  endfunction

  function automatic param_t small_param();
    return make_param(17669, 66, 75, 46, 16, 3);
  endfunction

  task automatic put_param(input logic [31:0] addr, input param_t p);
    logic [63:0] words[ParamWords];
    words[0] = {16'b0, 16'(p.l), 8'(p.omega_r), 8'(p.omega), 16'(p.n)};
    words[1] = {8'b0, 24'(p.threshold), 8'b0, 24'(p.n_mu)};
    words[2] = {
      12'b0,
      p.fwr_pad,
      p.fw_chunk,
      p.fw_be,
      p.ks_std,
      2'b0,
      6'(p.sigma_bytes),
      p.field_poly,
      8'(p.dup),
      8'(p.delta),
      8'(p.k),
      8'(p.n1)
    };
    words[3] = {11'b0, p.hash_rate72, 3'b0, p.hash_sha3, 8'h05, 8'h04, 8'h03, 8'h02, 8'h01};
    for (int w = 4; w < 12; w++) begin
      words[w] = '0;
      for (int b = 0; b < 8; b++) words[w][8*b+:8] = p.gen[8*(w-4)+b];
    end
    words[12] = {14'b0, p.dom_first_xof, p.dom_first_i, p.order_j, p.order_g, p.order_h};
    words[13] = {
      3'b0,
      5'(p.salt_bytes),
      2'b0,
      6'(p.seed_bytes),
      16'(p.ek_bytes),
      16'(p.off_s),
      16'(p.off_seed_ek)
    };
    words[14] = {16'(p.dk_bytes), 16'(p.off_seed_kem), 16'(p.off_sigma), 16'(p.off_seed_dk)};
    words[15] = {16'(p.ct_bytes), 16'(p.off_salt), 16'(p.off_v), 16'(p.off_u)};
    for (int w = 0; w < ParamWords; w++) u_dma.write_word(addr + 32'(8 * w), words[w] ^ p.extra[w]);
  endtask

  // descriptor
  typedef struct {
    logic [7:0]  opcode;
    logic [7:0]  flags;
    logic [31:0] tag;
    logic [31:0] addr[1:8];
    logic [63:0] extra[DescWords];
  } desc_t;

  function automatic desc_t make_desc(input int c, input logic [7:0] opcode,
                                      input logic [7:0] flags, input logic [31:0] tag);
    desc_t d;
    d.opcode = opcode;
    d.flags = flags;
    d.tag = tag;
    d.addr[1] = region(c) + ParamOffset;
    d.addr[2] = region(c) + EkOffset;
    d.addr[3] = region(c) + Dk0Offset;
    d.addr[4] = region(c) + Dk1Offset;
    d.addr[5] = region(c) + CtOffset;
    d.addr[6] = region(c) + Key0Offset;
    d.addr[7] = region(c) + Key1Offset;
    d.addr[8] = region(c) + SuppOffset;
    for (int w = 0; w < DescWords; w++) d.extra[w] = '0;
    return d;
  endfunction

  // write the descriptor into the next slot without ringing the doorbell
  task automatic put_desc(input int c, input desc_t d);
    logic [31:0] slot;
    logic [63:0] word;
    slot = region(c) + DescOffset + 32'(DescBytes * tail_tb[c]);
    for (int w = 0; w < DescWords; w++) begin
      if (w == 0) word = {d.tag, 16'b0, d.flags, d.opcode};
      else if (w <= 8) word = {32'b0, d.addr[w]};
      else word = '0;
      u_dma.write_word(slot + 32'(8 * w), word ^ d.extra[w]);
    end
    tail_tb[c] = ring_step(tail_tb[c], desc_size_tb[c]);
  endtask

  task automatic doorbell(input int c);
    write_reg(ctx_reg(c, CtxDescTail), 32'(tail_tb[c]));
  endtask

  task automatic submit(input int c, input desc_t d);
    put_desc(c, d);
    doorbell(c);
  endtask

  // wait for the next completion record of a context and check it
  task automatic wait_record(input int c);
    logic [31:0] data;
    int guard;
    guard = 0;
    do begin
      read_reg(ctx_reg(c, CtxCplTail), data);
      guard++;
      if (guard > Timeout / 8) $fatal(1, "context %0d: no completion record", c);
    end while (int'(data) == cpl_read_tb[c]);
  endtask

  task automatic check_record(input int c, input logic [7:0] status, input logic [31:0] tag,
                              input logic [7:0] opcode, input int index, input logic consume = 1'b1,
                              input logic supplied = 1'b0);
    logic [31:0] slot;
    logic [63:0] head, tail;
    longint write_cycle, read_cycle;
    slot = region(c) + CplOffset + 32'(CplBytes * cpl_read_tb[c]);
    head = u_dma.read_word(slot);
    tail = u_dma.read_word(slot + 8);
    expect_eq($sformatf("ctx %0d record tag", c), 64'(head[31:0]), 64'(tag));
    expect_eq($sformatf("ctx %0d record status", c), 64'(head[39:32]), 64'(status));
    expect_eq($sformatf("ctx %0d record opcode", c), 64'(head[47:40]), 64'(opcode));
    expect_eq($sformatf("ctx %0d record context", c), 64'(head[51:48]), 64'(c));
    expect_eq($sformatf("ctx %0d record supplied", c), 64'(head[CplSuppliedBit]), 64'(supplied));
    expect_eq($sformatf("ctx %0d record zero", c), head & 64'hFFE0_0000_0000_0000, 64'd0);
    expect_eq($sformatf("ctx %0d record tail zero", c), tail & 64'hFFFF_0000_0000_0000, 64'd0);
    expect_eq($sformatf("ctx %0d record index", c), 64'(tail[47:32]), 64'(index));

    // the count spans the descriptor fetch to the record write, give or take the pipeline
    write_cycle = -1;
    read_cycle  = -1;
    foreach (u_dma.log_q[i]) begin
      if (!u_dma.log_q[i].write && u_dma.log_q[i].addr == region(
              c
          ) + DescOffset + 32'(DescBytes * index)) begin
        read_cycle  = u_dma.log_q[i].offered;
        write_cycle = -1;
      end
      if (u_dma.log_q[i].write && u_dma.log_q[i].addr == slot && write_cycle < 0)
        write_cycle = u_dma.log_q[i].offered;
    end
    checks++;
    if (write_cycle < 0 || read_cycle < 0 ||
        longint'(tail[31:0]) > write_cycle - read_cycle + 4 ||
        (status != StAlarm && longint'(tail[31:0]) + 4 < write_cycle - read_cycle)) begin
      errors++;
      $error("ctx %0d cycle count %0d outside fetch %0d to write %0d", c, tail[31:0], read_cycle,
             write_cycle);
    end

    cpl_read_tb[c] = ring_step(cpl_read_tb[c], cpl_size_tb[c]);
    if (consume) write_reg(ctx_reg(c, CtxCplHead), 32'(cpl_read_tb[c]));
  endtask

  task automatic expect_job(input int c, input desc_t d, input logic [7:0] status, input int index,
                            input logic supplied = 1'b0);
    wait_record(c);
    check_record(c, status, d.tag, d.opcode, index, 1'b1, supplied);
  endtask

  function automatic int starts();
    return u_seq.start_q.size();
  endfunction

  function automatic int commands();
    return u_dma.log_q.size();
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle();
    logic [31:0] data;
    int guard;
    guard = 0;
    do begin
      read_reg(RegStatus, data);
      guard++;
      if (guard > Timeout / 8) $fatal(1, "engine stays busy");
    end while ((data & 32'hC) != 0);
    expect_eq("engine released when idle", 64'(owner), 64'd0);
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    axil_idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < NumCtx; c++) begin
      tail_tb[c] = 0;
      cpl_read_tb[c] = 0;
      desc_size_tb[c] = 0;
      cpl_size_tb[c] = 0;
    end
    u_dma.mem.delete();
    u_dma.log_q.delete();
    u_seq.start_q.delete();
  endtask

  `include "tb_dpk_host_tests.svh"

  initial begin
    axil_idle();
    reset_dut(4);
    test_reset_values();
    test_register_access();
    test_good_jobs();
    test_desc_errors();
    test_param_errors();
    test_window_errors();
    test_bus_errors();
    test_full_ring();
    test_ring_wrap();
    test_abort();
    test_abort_race();
    test_admission_steps();
    test_withdrawals();
    test_alarm();
    test_alarm_fetch();
    test_alarm_pulse();
    test_supplied_desc();
    test_supplied_param();
    test_supplied_window();
    test_ka_ctrl();
    test_round_robin();
    test_reset_in_traffic();
    test_random_traffic();
    test_key_status();
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("PASS tb_dpk_host: %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (3_000_000) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
