module dpk_mul_tb;

  import dpk_pkg::*;

  localparam int unsigned SubModNLatency = dpk_conv_pkg::SubModNLatency;
  localparam int unsigned StallLong = 40;

  logic clk_i;
  logic rst_ni;

  always begin
    clk_i = 1'b0;
    #5;
    clk_i = 1'b1;
    #5;
  end

  // unit ports
  logic seq_mul_en;
  logic seq_mul_clear;
  logic seq_mul_start;
  dpk_mul_cmd_t seq_mul_cmd;
  dpk_param_t seq_all_param;
  logic mul_seq_done;
  dpk_coef_req_t mul_coef0_req, mul_coef1_req;
  logic [CoefW-1:0] coef0_rdata, coef1_rdata;
  dpk_dense_req_t mul_dense_req[MaxLanes];
  logic [WordW-1:0] dense_rdata[MaxLanes];
  dpk_acc_rd_req_t mul_acc0_rd, mul_acc1_rd;
  dpk_acc_wr_req_t mul_acc0_wr, mul_acc1_wr;
  logic [WordW-1:0] acc0_rdata, acc1_rdata;
  dpk_submodn_req_t mul_conv_submodn;
  logic [RandMulAuxW-1:0] mul_conv_submodn_rand;
  logic mul_conv_stall;
  dpk_submodn_rsp_t conv_mul_submodn;
  logic [RandMulW-1:0] prng_mul_rand;

  logic prng_mul_valid;
  logic mul_prng_draw;
  logic mul_prng_want;
  logic mul_prng_boundary;

  // lane clocks run only in enabled cycles, on the active lanes or for a clear
  logic [MaxLanes-1:0] lane_gate;
  always_comb begin
    for (int r = 0; r < MaxLanes; r++)
    lane_gate[r] = seq_mul_en && ((r < (1 << seq_all_param.lanes_log2)) || seq_mul_clear);
  end

  dpk_mul u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .seq_mul_en_i           (seq_mul_en),
      .seq_mul_clear_i        (seq_mul_clear),
      .seq_mul_start_i        (seq_mul_start),
      .seq_mul_cmd_i          (seq_mul_cmd),
      .seq_all_param_i        (seq_all_param),
      .mul_seq_done_o         (mul_seq_done),
      .mul_coef0_req_o        (mul_coef0_req),
      .mul_coef1_req_o        (mul_coef1_req),
      .coef0_mul_rdata_i      (coef0_rdata),
      .coef1_mul_rdata_i      (coef1_rdata),
      .mul_dense_req_o        (mul_dense_req),
      .dense_mul_rdata_i      (dense_rdata),
      .mul_acc0_rd_o          (mul_acc0_rd),
      .mul_acc0_wr_o          (mul_acc0_wr),
      .acc0_mul_rdata_i       (acc0_rdata),
      .mul_acc1_rd_o          (mul_acc1_rd),
      .mul_acc1_wr_o          (mul_acc1_wr),
      .acc1_mul_rdata_i       (acc1_rdata),
      .mul_conv_submodn_o     (mul_conv_submodn),
      .mul_conv_submodn_rand_o(mul_conv_submodn_rand),
      .mul_conv_stall_o       (mul_conv_stall),
      .conv_mul_submodn_i     (conv_mul_submodn),
      .prng_mul_rand_i        (prng_mul_rand),
      .prng_mul_valid_i       (prng_mul_valid),
      .mul_prng_draw_o        (mul_prng_draw),
      .mul_prng_want_o        (mul_prng_want),
      .mul_prng_boundary_o    (mul_prng_boundary),
      .seq_mul_lane_gate_i    (lane_gate)
  );

  // ram ports, owned by the testbench outside the jobs
  logic tb_owns;
  dpk_coef_req_t tb_coef0_req, tb_coef1_req, coef0_req, coef1_req;
  dpk_dense_req_t tb_dense_req, dense_req[MaxLanes];
  dpk_acc_rd_req_t tb_acc_rd, acc0_rd, acc1_rd;
  dpk_acc_wr_req_t tb_acc0_wr, tb_acc1_wr, acc0_wr, acc1_wr;

  assign coef0_req = tb_owns ? tb_coef0_req : mul_coef0_req;
  assign coef1_req = tb_owns ? tb_coef1_req : mul_coef1_req;
  assign acc0_rd   = tb_owns ? tb_acc_rd : mul_acc0_rd;
  assign acc1_rd   = tb_owns ? tb_acc_rd : mul_acc1_rd;
  assign acc0_wr   = tb_owns ? tb_acc0_wr : mul_acc0_wr;
  assign acc1_wr   = tb_owns ? tb_acc1_wr : mul_acc1_wr;

  dpk_ram_1p #(
      .Depth(CoefDepth),
      .Width(CoefW)
  ) u_coef0 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cs_i   (coef0_req.cs),
      .we_i   (coef0_req.we),
      .addr_i (coef0_req.addr),
      .wdata_i(coef0_req.wdata),
      .rdata_o(coef0_rdata)
  );

  dpk_ram_1p #(
      .Depth(CoefDepth),
      .Width(CoefW)
  ) u_coef1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cs_i   (coef1_req.cs),
      .we_i   (coef1_req.we),
      .addr_i (coef1_req.addr),
      .wdata_i(coef1_req.wdata),
      .rdata_o(coef1_rdata)
  );

  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_dense
    assign dense_req[lane] = tb_owns ? tb_dense_req : mul_dense_req[lane];

    dpk_ram_1p #(
        .Depth(DenseDepth),
        .Width(WordW)
    ) u_dense (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .cs_i   (dense_req[lane].cs),
        .we_i   (dense_req[lane].we),
        .addr_i (dense_req[lane].addr),
        .wdata_i(dense_req[lane].wdata),
        .rdata_o(dense_rdata[lane])
    );
  end

  dpk_ram_1r1w #(
      .Depth(AccDepth),
      .Width(WordW)
  ) u_acc0 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_cs_i  (acc0_rd.cs),
      .rd_addr_i(acc0_rd.addr),
      .rd_data_o(acc0_rdata),
      .wr_cs_i  (acc0_wr.cs),
      .wr_addr_i(acc0_wr.addr),
      .wr_data_i(acc0_wr.wdata)
  );

  dpk_ram_1r1w #(
      .Depth(AccDepth),
      .Width(WordW)
  ) u_acc1 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_cs_i  (acc1_rd.cs),
      .rd_addr_i(acc1_rd.addr),
      .rd_data_o(acc1_rdata),
      .wr_cs_i  (acc1_wr.cs),
      .wr_addr_i(acc1_wr.addr),
      .wr_data_i(acc1_wr.wdata)
  );

  // test settings
  string case_dir;
  int unsigned stall_mode;
  int unsigned jobs;
  int unsigned clear_mid;
  int unsigned abort_chunk;
  logic abort_each;
  int unsigned then_lanes;
  logic relane;
  logic aux_forced;
  logic [RandMulAuxW-1:0] aux_value;
  logic hiding;
  logic hide_compare;
  logic t1_forced;
  int unsigned t1_value;
  int unsigned jitter_value;
  int unsigned n;
  int unsigned omega;
  int unsigned insert;
  int unsigned lanes_log2;
  logic [CoefAddrW-1:0] base1;
  logic [CoefAddrW-1:0] base2;
  int unsigned m;
  int errors = 0;

  logic [CoefW-1:0] coef0_image[CoefDepth];
  logic [CoefW-1:0] coef1_image[CoefDepth];
  logic [WordW-1:0] dense_image[DenseDepth];
  logic [WordW-1:0] expect_image[DenseDepth];

  // randomness source, a new word after every draw
  logic stall_long;
  logic en_drop;
  logic run_en;

  function automatic logic [RandMulW-1:0] fresh_rand();
    return RandMulW'({$urandom(), $urandom(), $urandom()});
  endfunction

  // forced auxiliary bits reach only the rotation share sampler and the hiding start sampler
  logic [RandMulW-1:0] rand_word;

  always_comb begin
    prng_mul_rand = rand_word;
    if (aux_forced && (u_dut.u_prep.state_q == u_dut.u_prep.PrepSample)) begin
      prng_mul_rand[RandMulMaskW+:RandMulAuxW] = aux_value;
    end
    if (t1_forced && u_dut.u_ctrl.tj_take) begin
      prng_mul_rand[RandMulMaskW+:RandMulAuxW] = RandMulAuxW'((jitter_value << 11) | t1_value);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rand_word <= '0;
      prng_mul_valid <= 1'b0;
      en_drop <= 1'b0;
    end else begin
      if (mul_prng_draw || !prng_mul_valid) rand_word <= fresh_rand();
      prng_mul_valid <= stall_long ? 1'b0 : (stall_mode == 0) ? 1'b1 : (($urandom() % 8) != 0);
      en_drop <= (stall_mode >= 2) && (($urandom() % 16) == 0);
    end
  end

  // start and clear pulses are given with the enable high
  assign seq_mul_en = run_en && (!en_drop || seq_mul_start || seq_mul_clear);

  // long stall in the middle of the second sweep
  int unsigned lane0_reads;
  int unsigned stall_count;
  logic long_done;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane0_reads <= 0;
      stall_long  <= 1'b0;
      stall_count <= 0;
      long_done   <= 1'b0;
    end else begin
      if (seq_mul_start) begin
        lane0_reads <= 0;
        long_done   <= 1'b0;
      end else if (mul_dense_req[0].cs && !tb_owns) begin
        lane0_reads <= lane0_reads + 1;
      end
      if (stall_mode != 0 && mul_prng_boundary) begin
        // a reseed taken at the chunk boundary
        stall_long  <= 1'b1;
        stall_count <= 1 + $urandom() % 30;
      end else if (stall_mode != 0 && lane0_reads == m + m / 2 && !long_done) begin
        stall_long  <= 1'b1;
        stall_count <= StallLong;
        long_done   <= 1'b1;
      end else if (stall_count > 1) begin
        stall_count <= stall_count - 1;
      end else if (stall_count == 1) begin
        stall_count <= 0;
        stall_long  <= 1'b0;
      end
    end
  end

  // submodn stand-in: (share0 ^ share1) - sa1 mod n after a fixed latency, frozen by stall
  dpk_submodn_rsp_t conv_pipe[SubModNLatency];
  logic last_req;
  int conv_errors;

  function automatic logic [NW-1:0] sub_mod_n(input logic [NW-1:0] value, input logic [NW-1:0] sa1);
    return NW'((32'(value) + 32'(n) - 32'(sa1)) % 32'(n));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SubModNLatency; s++) conv_pipe[s] <= '0;
      last_req <= 1'b0;
      conv_errors <= 0;
    end else if (seq_mul_clear) begin
      // the sequencer clears the conversion unit together with the multiplier
      for (int s = 0; s < SubModNLatency; s++) conv_pipe[s] <= '0;
      last_req <= 1'b0;
    end else if (!mul_conv_stall) begin
      conv_pipe[0].valid <= mul_conv_submodn.valid;
      conv_pipe[0].sa0 <= mul_conv_submodn.valid ? sub_mod_n(
          mul_conv_submodn.share0 ^ mul_conv_submodn.share1, mul_conv_submodn.sa1
      ) : '0;
      for (int s = 1; s < SubModNLatency; s++) conv_pipe[s] <= conv_pipe[s-1];
      last_req <= mul_conv_submodn.valid;
      if (mul_conv_submodn.valid) begin
        if (last_req) begin
          $error("submodn requests in consecutive cycles");
          conv_errors <= conv_errors + 1;
        end
        if (32'(NW'(mul_conv_submodn.share0 ^ mul_conv_submodn.share1)) >= n
            || 32'(mul_conv_submodn.sa1) >= n) begin
          $error("submodn operand out of range");
          conv_errors <= conv_errors + 1;
        end
        if (aux_forced && mul_conv_submodn.sa1 != NW'(aux_value)) begin
          $error("rotation share %0d, forced %0d", mul_conv_submodn.sa1, aux_value);
          conv_errors <= conv_errors + 1;
        end
      end
    end
  end

  // the conversion unit itself, compared with the stand-in on every result
  logic use_conv_rtl;
  dpk_submodn_rsp_t conv_rtl_rsp;
  dpk_param_t conv_param;
  dpk_conv_pkg::dpk_conv_b2a_out_t conv_b2a0, conv_b2a1;
  dpk_conv_pkg::dpk_conv_red_out_t conv_red0, conv_red1;
  int conv_mismatches;

  always_comb begin
    conv_param   = '0;
    conv_param.n = NW'(n);
  end

  dpk_conv u_conv (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .seq_conv_en_i          (seq_mul_en),
      .seq_conv_clear_i       (seq_mul_clear),
      .seq_all_param_i        (conv_param),
      .mul_conv_submodn_i     (mul_conv_submodn),
      .mul_conv_submodn_rand_i(mul_conv_submodn_rand),
      .mul_conv_stall_i       (mul_conv_stall),
      .conv_mul_submodn_o     (conv_rtl_rsp),
      .samp_conv_adv_i        (1'b0),
      .samp_conv_rand_i       ('0),
      .samp_conv_b2a0_i       ('0),
      .samp_conv_b2a1_i       ('0),
      .conv_samp_b2a0_o       (conv_b2a0),
      .conv_samp_b2a1_o       (conv_b2a1),
      .samp_conv_red0_i       ('0),
      .samp_conv_red1_i       ('0),
      .conv_samp_red0_o       (conv_red0),
      .conv_samp_red1_o       (conv_red1)
  );

  logic unused_conv;
  assign unused_conv = ^{conv_b2a0, conv_b2a1, conv_red0, conv_red1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_mismatches <= 0;
    end else if (use_conv_rtl && seq_mul_en && !mul_conv_stall) begin
      if (conv_rtl_rsp.valid != conv_pipe[SubModNLatency-1].valid
          || (conv_rtl_rsp.valid && conv_rtl_rsp.sa0 != conv_pipe[SubModNLatency-1].sa0)) begin
        $error("conversion unit gave %0d/%0d, stand-in %0d/%0d", conv_rtl_rsp.valid,
               conv_rtl_rsp.sa0, conv_pipe[SubModNLatency-1].valid,
               conv_pipe[SubModNLatency-1].sa0);
        conv_mismatches <= conv_mismatches + 1;
      end
    end
  end

  assign conv_mul_submodn = use_conv_rtl ? conv_rtl_rsp : conv_pipe[SubModNLatency-1];

  // reads of the second segment and changes of segment, to see that hiding took effect
  longint unsigned seg_b_reads;
  longint unsigned seg_changes;
  logic last_seg;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_b_reads <= 0;
      seg_changes <= 0;
      last_seg <= 1'b0;
    end else if (u_dut.ctrl_rd.read) begin
      last_seg <= u_dut.ctrl_rd.read_seg;
      if (u_dut.ctrl_rd.read_seg == dpk_mul_pkg::SegB) seg_b_reads <= seg_b_reads + 1;
      if (u_dut.ctrl_rd.read_seg != last_seg) seg_changes <= seg_changes + 1;
    end
  end

  // chunk boundaries of the running job
  int unsigned boundaries;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundaries <= 0;
    end else if (seq_mul_start) begin
      boundaries <= 0;
    end else if (mul_prng_boundary) begin
      boundaries <= boundaries + 1;
    end
  end

  // the stand-in needs no random bits
  logic unused_rand;
  assign unused_rand = ^mul_conv_submodn_rand;

  // stimulus
  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic load_rams();
    tb_owns = 1'b1;
    for (int unsigned a = 0; a < CoefDepth; a++) begin
      tb_coef0_req <= '{cs: 1'b1, we: 1'b1, addr: CoefAddrW'(a), wdata: coef0_image[a]};
      tb_coef1_req <= '{cs: 1'b1, we: 1'b1, addr: CoefAddrW'(a), wdata: coef1_image[a]};
      tick();
    end
    tb_coef0_req <= '0;
    tb_coef1_req <= '0;
    for (int unsigned a = 0; a < m; a++) begin
      tb_dense_req <= '{cs: 1'b1, we: 1'b1, addr: DenseAddrW'(a), wdata: dense_image[a]};
      tb_acc0_wr   <= '{cs: 1'b1, addr: AccAddrW'(a), wdata: {$urandom(), $urandom()}};
      tb_acc1_wr   <= '{cs: 1'b1, addr: AccAddrW'(a), wdata: {$urandom(), $urandom()}};
      tick();
    end
    tb_dense_req <= '0;
    tb_acc0_wr   <= '0;
    tb_acc1_wr   <= '0;
    tick();
    tb_owns = 1'b0;
  endtask

  task automatic check_product(int unsigned job);
    logic [WordW-1:0] share0;
    logic [WordW-1:0] share1;
    int unsigned wrong = 0;
    tb_owns = 1'b1;
    for (int unsigned a = 0; a < m; a++) begin
      tb_acc_rd <= '{cs: 1'b1, addr: AccAddrW'(a)};
      tick();
      #1;
      share0 = acc0_rdata;
      share1 = acc1_rdata;
      if ((share0 ^ share1) !== expect_image[a]) begin
        if (wrong < 5) begin
          $error("job %0d word %0d: shares xor to %h, expected %h", job, a, share0 ^ share1,
                 expect_image[a]);
        end
        wrong++;
      end
      if (share1 == expect_image[a] && expect_image[a] != '0 && (a + 1) * 64 <= n) begin
        $error("job %0d word %0d: share 1 carries the product unmasked", job, a);
        wrong++;
      end
    end
    tb_acc_rd <= '0;
    tick();
    tb_owns = 1'b0;
    errors += wrong;
  endtask

  task automatic run_job(int unsigned job, output int unsigned cycles);
    cycles = 0;
    run_en = 1'b1;
    seq_mul_start <= 1'b1;
    tick();
    seq_mul_start <= 1'b0;
    cycles = 1;
    while (!(mul_seq_done)) begin
      tick();
      cycles++;
      if (cycles > 4 * ((omega + 1) * (m + 11) + 400)) begin
        $fatal(1, "job %0d: no done after %0d cycles", job, cycles);
      end
    end
    tick();
    run_en = 1'b0;
    tick(2);
    if (boundaries != ((omega + (1 << lanes_log2) - 1) >> lanes_log2) - 1) begin
      $error("job %0d: %0d chunk boundaries", job, boundaries);
      errors++;
    end
  endtask

  task automatic clear_in_flight();
    int unsigned wait_cycles;
    run_en = 1'b1;
    seq_mul_start <= 1'b1;
    tick();
    seq_mul_start <= 1'b0;
    wait_cycles = 0;
    while (lane0_reads < m + 3 && wait_cycles < 10 * (m + 200)) begin
      tick();
      wait_cycles++;
    end
    seq_mul_clear <= 1'b1;
    tick();
    seq_mul_clear <= 1'b0;
    tick(3);
    if (u_dut.u_ctrl.state_q != u_dut.u_ctrl.CtrlIdle) begin
      $error("clear left the controller busy");
      errors++;
    end
    if (u_dut.g_lane[0].u_branch.entry_q != '0 || u_dut.g_lane[0].u_branch.win_q != '0
        || u_dut.u_prep.rot_q != '0 || u_dut.u_wr0.out_q != '0 || u_dut.u_mask.sigma_q != '0
        || u_dut.g_lane[0].u_branch.head_q != '0 || u_dut.g_lane[0].u_branch.start_bit_q != '0
        || u_dut.u_wr0.win_q != '0 || u_dut.u_wr0.head_q != '0 || u_dut.u_wr1.win_q != '0
        || u_dut.u_ctrl.sel_q != '0 || u_dut.u_ctrl.t1_q != '0) begin
      $error("clear left secret registers set");
      errors++;
    end
    run_en = 1'b0;
    tick(2);
  endtask

  // clears at every cycle offset of one chunk's conversions, from its first request to two cycles
  // after its last result is staged, with the enable held or dropped right after the clear pulse
  int unsigned prep_starts;
  int unsigned since_first_req;
  logic first_req_seen;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_starts <= 0;
      since_first_req <= 0;
      first_req_seen <= 1'b0;
    end else if (seq_mul_start) begin
      prep_starts <= 0;
      since_first_req <= 0;
      first_req_seen <= 1'b0;
    end else begin
      if (seq_mul_en && u_dut.ctrl_prep_start) begin
        prep_starts <= prep_starts + 1;
        first_req_seen <= 1'b0;
        since_first_req <= 0;
      end else if (first_req_seen) begin
        since_first_req <= since_first_req + 1;
      end else if (mul_conv_submodn.valid && prep_starts == abort_chunk + 1) begin
        first_req_seen <= 1'b1;
      end
    end
  end

  // returns one step after an edge, once the counters have settled
  task automatic wait_first_request();
    int unsigned wait_cycles = 0;
    #1;
    while (!(first_req_seen && prep_starts == abort_chunk + 1)) begin
      tick();
      #1;
      wait_cycles++;
      if (wait_cycles > 20 * (m + 200)) $fatal(1, "no conversion request of chunk %0d", abort_chunk);
    end
  endtask

  task automatic check_cleared(int unsigned offset, string kind);
    logic dirty;
    dirty = (u_dut.u_prep.result_q != '0) || (conv_rtl_rsp.sa0 != '0);
    for (int r = 0; r < MaxLanes; r++) begin
      if (u_dut.u_prep.entry[r] != '0) dirty = 1'b1;
    end
    if (u_dut.g_lane[0].u_branch.entry_q != '0 || u_dut.g_lane[1].u_branch.entry_q != '0
        || u_dut.g_lane[2].u_branch.entry_q != '0 || u_dut.g_lane[3].u_branch.entry_q != '0
        || u_dut.u_prep.rot_q != '0 || u_dut.u_ctrl.state_q != u_dut.u_ctrl.CtrlIdle) begin
      dirty = 1'b1;
    end
    if (dirty) begin
      $error("%s at offset %0d left share registers set", kind, offset);
      errors++;
    end
  endtask

  task automatic abort_sweep(output int unsigned span);
    int unsigned cycles;
    // an undisturbed job gives the span of the chunk's conversions
    span = 0;
    run_en = 1'b1;
    seq_mul_start <= 1'b1;
    tick();
    seq_mul_start <= 1'b0;
    wait_first_request();
    while (u_dut.u_prep.state_q != u_dut.u_prep.PrepReady) begin
      tick();
      #1;
      span++;
    end
    span += 3;
    while (!mul_seq_done) tick();
    tick();
    run_en = 1'b0;
    tick(2);
    for (int unsigned offset = 0; offset <= span; offset++) begin
      for (int variant = 0; variant < 2; variant++) begin
        run_en = 1'b1;
        seq_mul_start <= 1'b1;
        tick();
        seq_mul_start <= 1'b0;
        wait_first_request();
        tick(offset);
        seq_mul_clear <= 1'b1;
        tick();
        seq_mul_clear <= 1'b0;
        if (variant == 1) run_en <= 1'b0;
        tick(2);
        #1;
        check_cleared(offset, variant == 0 ? "clear with the enable held" :
                                             "clear with the enable dropped");
        run_en = 1'b0;
        tick(2);
      end
    end
    // the next job runs as if nothing had happened
    run_job(0, cycles);
    check_product(0);
  endtask

  int unsigned target;
  int unsigned chunks;
  longint unsigned total_cycles;
  int unsigned cycles;
  int file;
  int fields;

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case");
    if (!$value$plusargs("stall=%d", stall_mode)) stall_mode = 0;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 1;
    if (!$value$plusargs("clear_mid=%d", clear_mid)) clear_mid = 0;
    abort_each = $value$plusargs("abort_chunk=%d", abort_chunk);
    use_conv_rtl = $test$plusargs("conv_rtl");
    relane = $value$plusargs("then_lanes=%d", then_lanes);
    aux_forced = $value$plusargs("aux=%d", aux_value);
    hiding = $test$plusargs("hiding");
    hide_compare = $test$plusargs("hide_compare");
    t1_forced = $value$plusargs("t1=%d", t1_value);
    if (!$value$plusargs("jitter=%d", jitter_value)) jitter_value = 0;

    file = $fopen({case_dir, "/params.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/params.txt", case_dir);
    fields = $fscanf(file, "%d %d %d %d %d %d", n, omega, insert, lanes_log2, base1, base2);
    if (fields != 6) $fatal(1, "bad params.txt");
    $fclose(file);
    $readmemh({case_dir, "/coef0.hex"}, coef0_image);
    $readmemh({case_dir, "/coef1.hex"}, coef1_image);
    $readmemh({case_dir, "/dense.hex"}, dense_image);
    $readmemh({case_dir, "/expect.hex"}, expect_image);
    m = (n + 63) / 64;

    seq_mul_cmd = '{
        sparse1_base: base1,
        sparse2_base: base2,
        weight: 8'(omega),
        insert: insert[0]
    };
    seq_all_param = '0;
    seq_all_param.n = NW'(n);
    seq_all_param.m = WordCountW'(m);
    seq_all_param.omega = 8'(omega);
    seq_all_param.lanes_log2 = LaneW'(lanes_log2);
    seq_all_param.hiding = hiding;
    if (t1_forced && (t1_value == 0 || t1_value >= m)) $fatal(1, "+t1 must lie in [1, m - 1]");

    rst_ni = 1'b1;
    tb_owns = 1'b1;
    run_en = 1'b0;
    seq_mul_clear = 1'b0;
    seq_mul_start = 1'b0;
    tb_coef0_req = '0;
    tb_coef1_req = '0;
    tb_dense_req = '0;
    tb_acc_rd = '0;
    tb_acc0_wr = '0;
    tb_acc1_wr = '0;

    // The reset falls before the first clock edge. A flop behind a closed lane gate sees no clock
    // in reset, so it takes its reset arm only on this edge, which a simulator that starts every
    // variable at zero would not see at time zero.
    #1;
    rst_ni = 1'b0;
    tick(3);
    rst_ni = 1'b1;
    tick(2);

    if (clear_mid != 0) begin
      load_rams();
      clear_in_flight();
    end

    if (abort_each) begin
      int unsigned span;
      load_rams();
      abort_sweep(span);
      errors += conv_errors + conv_mismatches;
      if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
      $display("PASS dpk_mul clears at %0d offsets of chunk %0d, each with the enable held and dropped",
               span + 1, abort_chunk);
      $finish;
    end

    total_cycles = 0;
    for (int unsigned job = 0; job < jobs; job++) begin
      load_rams();
      run_job(job, cycles);
      check_product(job);
      total_cycles += 64'(cycles);
      $display("LATENCY job %0d cycles %0d", job, cycles);
    end

    chunks = (omega + (1 << lanes_log2) - 1) >> lanes_log2;
    target = chunks * (m + 11) + 4 * (1 << lanes_log2) + 40;
    $display("LATENCY%s n %0d omega %0d lanes %0d average %0d target %0d", hiding ? "_HIDDEN" : "",
             n, omega, 1 << lanes_log2, total_cycles / 64'(jobs), target);

    // the same jobs again with hiding, against at most 5 added cycles per chunk
    if (hide_compare) begin
      longint unsigned plain_cycles;
      real extra;
      plain_cycles = total_cycles;
      total_cycles = 0;
      seq_all_param.hiding = 1'b1;
      for (int unsigned job = 0; job < jobs; job++) begin
        load_rams();
        run_job(job, cycles);
        check_product(job);
        total_cycles += 64'(cycles);
        $display("LATENCY hidden job %0d cycles %0d", job, cycles);
      end
      extra = (real'(total_cycles) - real'(plain_cycles)) / real'(jobs * chunks);
      $display(
          "HIDING n %0d omega %0d lanes %0d plain %0d hidden %0d chunks %0d extra %.2f per chunk",
          n, omega, 1 << lanes_log2, plain_cycles / 64'(jobs), total_cycles / 64'(jobs), chunks,
          extra);
      if (extra > 5.0) begin
        $error("hiding adds %.2f cycles per chunk, more than 5", extra);
        errors++;
      end
      seq_all_param.hiding = hiding;
    end

    // one more job at another lane count, with no clear in between
    if (relane) begin
      lanes_log2 = then_lanes;
      seq_all_param.lanes_log2 = LaneW'(lanes_log2);
      load_rams();
      run_job(jobs, cycles);
      check_product(jobs);
      $display("LATENCY job %0d cycles %0d at %0d lanes", jobs, cycles, 1 << lanes_log2);
    end

    // a hidden sweep reads part of the vector in its second segment in every chunk
    if ((hiding || hide_compare) && m >= 16
        && (seg_b_reads < 64'(chunks) || seg_changes < 64'(2 * chunks))) begin
      $error("hiding took no effect: %0d second-segment reads, %0d segment changes in %0d chunks",
             seg_b_reads, seg_changes, chunks);
      errors++;
    end
    if ((!(hiding || hide_compare) || m < 16) && seg_b_reads != 0) begin
      $error("%0d second-segment reads without hiding", seg_b_reads);
      errors++;
    end
    $display("SEGMENTS second-segment reads %0d, segment changes %0d", seg_b_reads, seg_changes);

    errors += conv_errors + conv_mismatches;
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("PASS dpk_mul n %0d omega %0d lanes %0d insert %0d stall %0d jobs %0d conversion %s%s",
             n, omega, 1 << lanes_log2, insert, stall_mode, jobs, use_conv_rtl ? "unit" : "model",
             hiding ? " hiding" : "");
    $finish;
  end

endmodule
