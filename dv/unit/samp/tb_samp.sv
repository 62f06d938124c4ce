module tb_samp;

  import dpk_pkg::*;
  import dpk_conv_pkg::*;

  localparam int unsigned StreamWords = 1536;
  localparam int unsigned Timeout = 200000;

  logic clk, rst_n;
  logic en, clear, start, done;
  logic en_run, en_drop;
  bit en_gap;
  int en_low;
  longint unsigned trace_q;
  int unsigned trace_cycle;

  // the unit enable drops at random with +en_gap, but never under a clear, a start or a done
  assign en = en_run && (clear || start || done || !en_drop);
  dpk_samp_cmd_t cmd;
  dpk_param_t param;
  dpk_strm_t strm0, strm1;
  logic strm_ready;
  dpk_coef_req_t coef0_req, coef1_req;
  logic [CoefW-1:0] coef0_rdata, coef1_rdata;
  dpk_dense_req_t dense_req;
  logic [RandSampW-1:0] prng_rand;
  logic prng_valid, prng_draw;
  logic conv_adv;
  logic [ConvRandW-1:0] conv_rand;
  dpk_conv_b2a_in_t b2a_in0, b2a_in1;
  dpk_conv_b2a_out_t b2a_out0, b2a_out1;
  dpk_conv_red_in_t red_in0, red_in1;
  dpk_conv_red_out_t red_out0, red_out1;
  dpk_submodn_rsp_t submodn_rsp;

  dpk_samp dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .seq_samp_en_i      (en),
      .seq_samp_clear_i   (clear),
      .seq_samp_start_i   (start),
      .seq_samp_cmd_i     (cmd),
      .samp_seq_done_o    (done),
      .seq_all_param_i    (param),
      .keccak_samp_strm0_i(strm0),
      .keccak_samp_strm1_i(strm1),
      .samp_keccak_ready_o(strm_ready),
      .samp_coef0_req_o   (coef0_req),
      .samp_coef1_req_o   (coef1_req),
      .coef0_samp_rdata_i (coef0_rdata),
      .coef1_samp_rdata_i (coef1_rdata),
      .samp_dense_req_o   (dense_req),
      .prng_samp_rand_i   (prng_rand),
      .prng_samp_valid_i  (prng_valid),
      .samp_prng_draw_o   (prng_draw),
      .samp_conv_adv_o    (conv_adv),
      .samp_conv_rand_o   (conv_rand),
      .samp_conv_b2a0_o   (b2a_in0),
      .samp_conv_b2a1_o   (b2a_in1),
      .conv_samp_b2a0_i   (b2a_out0),
      .conv_samp_b2a1_i   (b2a_out1),
      .samp_conv_red0_o   (red_in0),
      .samp_conv_red1_o   (red_in1),
      .conv_samp_red0_i   (red_out0),
      .conv_samp_red1_i   (red_out1)
  );

  dpk_conv u_conv (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .seq_conv_en_i          (en),
      .seq_conv_clear_i       (clear),
      .seq_all_param_i        (param),
      .mul_conv_submodn_i     ('0),
      .mul_conv_submodn_rand_i('0),
      .mul_conv_stall_i       (1'b0),
      .conv_mul_submodn_o     (submodn_rsp),
      .samp_conv_adv_i        (conv_adv),
      .samp_conv_rand_i       (conv_rand),
      .samp_conv_b2a0_i       (b2a_in0),
      .samp_conv_b2a1_i       (b2a_in1),
      .conv_samp_b2a0_o       (b2a_out0),
      .conv_samp_b2a1_o       (b2a_out1),
      .samp_conv_red0_i       (red_in0),
      .samp_conv_red1_i       (red_in1),
      .conv_samp_red0_o       (red_out0),
      .conv_samp_red1_o       (red_out1)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // coefficient rams, one per share, read data held until the next read
  logic [CoefW-1:0] coef0_mem[ CoefDepth];
  logic [CoefW-1:0] coef1_mem[ CoefDepth];
  logic [WordW-1:0] dense_mem[DenseDepth];

  always_ff @(posedge clk) begin
    if (coef0_req.cs && coef0_req.we) coef0_mem[coef0_req.addr] <= coef0_req.wdata;
    if (coef0_req.cs && !coef0_req.we) coef0_rdata <= coef0_mem[coef0_req.addr];
    if (coef1_req.cs && coef1_req.we) coef1_mem[coef1_req.addr] <= coef1_req.wdata;
    if (coef1_req.cs && !coef1_req.we) coef1_rdata <= coef1_mem[coef1_req.addr];
    if (dense_req.cs && dense_req.we) dense_mem[dense_req.addr] <= dense_req.wdata;
  end

  // squeeze stream with random gaps; share 1 is a fresh mask per word
  logic [WordW-1:0] stream_mem[StreamWords];
  logic [WordW-1:0] mask_mem[StreamWords];
  int unsigned stream_ptr;
  logic public_stream;
  logic stream_on;
  logic gap;

  always_comb begin
    strm0 = '0;
    strm1 = '0;
    if (rst_n && stream_on && !gap && stream_ptr < StreamWords) begin
      strm0.valid = 1'b1;
      strm1.valid = 1'b1;
      strm0.strb = '1;
      strm1.strb = '1;
      strm0.data = public_stream ? stream_mem[stream_ptr]
                                 : stream_mem[stream_ptr] ^ mask_mem[stream_ptr];
      strm1.data = public_stream ? '0 : mask_mem[stream_ptr];
    end
  end

  int draws;
  int unsigned rand_gap;
  bit no_gaps;
  bit keccak_pace;
  int unsigned block_taken, perm_wait;
  logic stream_restart;
  int unsigned region_lo, region_hi;
  int refills, compactions;
  int port_holds;
  int chunk_fills, chunk_drops, key_skips, word_skips;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_ptr <= 0;
      gap <= 1'b0;
      prng_valid <= 1'b0;
      prng_rand <= '0;
      draws <= 0;
      refills <= 0;
      compactions <= 0;
      port_holds <= 0;
      chunk_fills <= 0;
      chunk_drops <= 0;
      key_skips <= 0;
      word_skips <= 0;
      en_drop <= 1'b0;
      en_low <= 0;
      block_taken <= 0;
      perm_wait <= 0;
    end else begin
      if (!en) en_low <= en_low + 1;
      en_drop <= en_gap && ($urandom_range(0, 7) == 0);
      // ram requests folded with their cycle, to compare address sequences across data
      if (stream_restart) begin
        trace_q <= 0;
        trace_cycle <= 0;
      end else begin
        trace_cycle <= trace_cycle + 1;
        if (coef0_req.cs)
          trace_q <= (trace_q * 64'd1099511628211) ^ {
            32'(trace_cycle), 22'(0), coef0_req.we, coef0_req.addr
          };
      end
      // a word mode sample stored while the check wants the ram port
      if (dut.store && dut.word_mode_q && (dut.state_q == dpk_samp_pkg::StLoad
          || dut.state_q == dpk_samp_pkg::StPass || dut.state_q == dpk_samp_pkg::StWrite))
        port_holds <= port_holds + 1;
      // the sampler writes only its vectors and the spare slots after them
      if (coef0_req.cs && coef0_req.we
          && (int'(coef0_req.addr) < region_lo || int'(coef0_req.addr) >= region_hi))
        $fatal(
            1, "coefficient write at %0d outside [%0d, %0d)", coef0_req.addr, region_lo, region_hi
        );
      // blocks squeezed after the duplicate check began, and blocks placed at the first open slot
      if (dut.ctrl_en && dut.state_q == dpk_samp_pkg::StPlan && dut.state_d == dpk_samp_pkg::StFill
          && int'(dut.rp_q) != region_lo)
        refills <= refills + 1;
      if (dut.ctrl_en && dut.state_q == dpk_samp_pkg::StPlan && dut.state_d == dpk_samp_pkg::StFill
          && dut.avail == '0 && dut.sp_q > dut.fill_limit)
        compactions <= compactions + 1;
      // whole chunks filled for a vector with another after it, stored samples dropped when the
      // next vector starts, and bytes skipped at the end of a chunk or a padded vector
      if (dut.ctrl_en && dut.state_q == dpk_samp_pkg::StPlan && dut.state_d == dpk_samp_pkg::StFill
          && dut.chunk_hold)
        chunk_fills <= chunk_fills + 1;
      if (dut.ctrl_en && dut.state_q == dpk_samp_pkg::StPlan && dut.chunk_q
          && dut.wp_q == dut.vec_end_q && dut.wp_q != dut.final_end && dut.avail != '0)
        chunk_drops <= chunk_drops + 1;
      if (dut.skip != '0 && !dut.word_mode_q) key_skips <= key_skips + 1;
      if (dut.skip != '0 && dut.word_mode_q) word_skips <= word_skips + 1;
      if (stream_restart) stream_ptr <= 0;
      else if (strm0.valid && strm_ready) stream_ptr <= stream_ptr + 1;
      // paced like the keccak unit: 17 words, then a permutation of 121 cycles
      if (keccak_pace) begin
        if (stream_restart) begin
          block_taken <= 0;
          perm_wait   <= 0;
          gap         <= 1'b0;
        end else if (strm0.valid && strm_ready && block_taken == 16) begin
          block_taken <= 0;
          perm_wait   <= 121;
          gap         <= 1'b1;
        end else if (strm0.valid && strm_ready) begin
          block_taken <= block_taken + 1;
        end else if (perm_wait > 1) begin
          perm_wait <= perm_wait - 1;
        end else begin
          perm_wait <= 0;
          gap <= 1'b0;
        end
      end else if (!strm0.valid || strm_ready) gap <= !no_gaps && ($urandom_range(0, 9) < 2);
      prng_valid <= no_gaps || ($urandom_range(0, rand_gap - 1) != 0);
      for (int k = 0; k < int'(RandSampW); k += 32) prng_rand[k+:32] <= $urandom();
      if (prng_draw && !prng_valid) $fatal(1, "draw without valid randomness");
      if (prng_draw) draws <= draws + 1;
      if (submodn_rsp != '0) $fatal(1, "conversion answered a request nobody made");
    end
  end

  // one case from the model's files
  int errors;
  int key_cases, word_runs;
  int chunk_cases, be_cases, pad_odd_cases;
  int one_cases, one_from_clear;
  bit from_clear;
  int word_cycles[string];
  longint unsigned word_trace[string];
  int timing_pairs;

  // reset leaves the reduction pipelines of both shares empty, as a clear does
  task automatic check_reset_state();
    if ({dut.u_barrett0.mu_ll_q, dut.u_barrett0.mu_lh_q, dut.u_barrett0.mu_hl_q,
         dut.u_barrett0.mu_hh_q, dut.u_barrett0.value_s1_q, dut.u_barrett0.carry_s1_q,
         dut.u_barrett0.quotient_q, dut.u_barrett0.value_s2_q, dut.u_barrett0.carry_s2_q,
         dut.u_barrett0.qn_low_q, dut.u_barrett0.qn_high_q, dut.u_barrett0.value_s3_q,
         dut.u_barrett0.carry_s3_q, dut.u_barrett0.rem_s4_q, dut.u_barrett0.carry_s4_q,
         dut.u_barrett0.rem_s5_q, dut.u_barrett0.carry_s5_q} != '0) begin
      errors++;
      $error("share 0 reduction pipeline not empty after reset");
    end
    if ({dut.u_barrett1.mu_ll_q, dut.u_barrett1.mu_lh_q, dut.u_barrett1.mu_hl_q,
         dut.u_barrett1.mu_hh_q, dut.u_barrett1.value_s1_q, dut.u_barrett1.carry_s1_q,
         dut.u_barrett1.quotient_q, dut.u_barrett1.value_s2_q, dut.u_barrett1.carry_s2_q,
         dut.u_barrett1.qn_low_q, dut.u_barrett1.qn_high_q, dut.u_barrett1.value_s3_q,
         dut.u_barrett1.carry_s3_q, dut.u_barrett1.rem_s4_q, dut.u_barrett1.carry_s4_q,
         dut.u_barrett1.rem_s5_q, dut.u_barrett1.carry_s5_q} != '0) begin
      errors++;
      $error("share 1 reduction pipeline not empty after reset");
    end
  endtask

  task automatic run_case(input string dir, input int abort_after, input bit with_clear);
    int fd, code;
    logic [1:0] mode, vectors;
    logic [15:0] n;
    logic [23:0] n_mu, threshold;
    logic [WordCountW-1:0] m;
    logic [5:0] n_tail;
    logic [7:0] weight;
    logic [CoefAddrW-1:0] base;
    logic be, chunk, pad;
    int count;
    logic [WordW-1:0] expect_mem[$];
    logic [WordW-1:0] expect_words[2048];
    int cycles;
    int case_errors;
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL samp: no case file in %s", dir);
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d",
        mode,
        n,
        n_mu,
        threshold,
        m,
        n_tail,
        vectors,
        weight,
        base,
        count,
        be,
        chunk,
        pad
    );
    $fclose(fd);
    if (code != 13) $fatal(1, "FAIL samp: bad case file in %s", dir);
    $readmemh({dir, "/stream.hex"}, stream_mem);
    $readmemh({dir, "/expect.hex"}, expect_words);
    for (int j = 0; j < StreamWords; j++) mask_mem[j] = {$urandom(), $urandom()};
    for (int j = 0; j < CoefDepth; j++) begin
      coef0_mem[j] = 16'($urandom());
      coef1_mem[j] = 16'($urandom());
    end
    for (int j = 0; j < DenseDepth; j++) dense_mem[j] = {$urandom(), $urandom()};
    public_stream = (mode == 2'd2);
    region_lo = int'(base);
    // word mode has no spare slots
    region_hi = int'(base) + int'(vectors) * int'(weight) + ((mode == 2'd1) ? 0 : SpareCoefs);
    param = '0;
    param.n = n;
    param.m = m;
    param.n_tail = n_tail;
    param.n_mu = n_mu;
    param.threshold = threshold;
    param.omega = weight;
    param.omega_r = weight;
    if (mode == 2'd0) key_cases++;
    if (mode == 2'd1) word_runs++;
    if (chunk) chunk_cases++;
    if (be) be_cases++;
    if (pad && weight[0]) pad_odd_cases++;
    if (mode != 2'd2 && weight == 8'd1) begin
      one_cases++;
      if (from_clear) one_from_clear++;
    end
    @(negedge clk);
    stream_restart = 1'b1;
    @(negedge clk);
    stream_restart = 1'b0;
    stream_on = 1'b1;
    cmd = '{
        mode: dpk_samp_mode_e'(mode),
        vectors: vectors,
        weight: weight,
        base: base,
        be: be,
        chunk: chunk,
        pad: pad
    };
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    cycles = 0;
    while (!done && cycles < Timeout && (abort_after == 0 || cycles < abort_after)) begin
      @(negedge clk);
      cycles++;
    end
    if (abort_after != 0) begin
      // zeroize in the middle of the command; every secret register is clear a cycle later
      clear = 1'b1;
      stream_on = 1'b0;
      @(negedge clk);
      clear = 1'b0;
      if (dut.state_q != dpk_samp_pkg::StIdle || dut.u_bytes.bytes0_q != '0 || dut.u_bytes.bytes1_q != '0
          || dut.bank0_q[0] != '0 || dut.bank1_q[3] != '0 || dut.inflight_q != '0
          || dut.u_barrett0.value_s1_q != '0 || dut.u_barrett1.rem_s5_q != '0
          || u_conv.u_b2a.arith0_q != '0 || u_conv.u_b2a.arith1_q != '0
          || dut.g_match[0].u_match.seen1_o != 1'b0
          || dut.u_scale.product0_s3_q != '0 || dut.u_scale.product1_s3_q != '0
          || dut.u_scale.arith1_s0_q != '0 || dut.u_scale.part1_s1_q != '0
          || dut.u_scale.low1_s2_q != '0
          || dut.u_resolve.collide1_q != '0
          || dut.u_resolve.hit1_q[1][0] != 1'b0 || dut.u_resolve.hit1_q[3][2] != 1'b0
          || coef0_req.cs || coef1_req.cs) begin
        errors++;
        $error("%s: state left after the clear", dir);
      end
      $display("case %s: cleared after %0d cycles", dir, cycles);
      from_clear = 1'b1;
      return;
    end
    if (!done) $fatal(1, "FAIL samp: %s did not finish", dir);
    @(negedge clk);
    if (done) $fatal(1, "FAIL samp: %s done longer than one cycle", dir);
    case_errors = 0;
    for (int j = 0; j < count; j++) begin
      logic [WordW-1:0] got;
      got = (mode == 2'd2) ? dense_mem[j]
          : WordW'(coef0_mem[int'(base)+j] ^ coef1_mem[int'(base)+j]);
      if (got != expect_words[j]) begin
        errors++;
        case_errors++;
        if (errors < 20)
          $error("%s: position %0d got %0h expected %0h", dir, j, got, expect_words[j]);
      end
    end
    $display("case %s: %0d values checked, %0d mismatches, %0d cycles, %0d stream words", dir,
             count, case_errors, cycles, stream_ptr);
    // without stalls a word mode command takes a cycle count set by its parameters alone
    if (mode == 2'd1 && no_gaps) begin
      string key;
      key = $sformatf("n %0d, omega_r %0d, vectors %0d, base %0d, pad %0d", n, weight, vectors,
                      base, pad);
      if (word_cycles.exists(key) && word_cycles[key] != cycles) begin
        errors++;
        $error("%s: %0d cycles, an earlier case with %s took %0d", dir, cycles, key,
               word_cycles[key]);
      end
      if (word_trace.exists(key) && word_trace[key] != trace_q) begin
        errors++;
        $error("%s: ram address sequence differs from an earlier case with %s", dir, key);
      end
      if (word_cycles.exists(key)) timing_pairs++;
      else begin
        word_cycles[key] = cycles;
        word_trace[key]  = trace_q;
      end
    end
    // zeroize after every other case; the stream source stops either way
    stream_on  = 1'b0;
    from_clear = with_clear;
    if (with_clear) begin
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
    end
  endtask

  initial begin
    string case_root, name;
    int fd, cases;
    errors = 0;
    cases = 0;
    en_run = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    cmd = '0;
    param = '0;
    stream_restart = 1'b0;
    stream_on = 1'b0;
    region_lo = 0;
    region_hi = CoefDepth;
    public_stream = 1'b0;
    if (!$value$plusargs("cases=%s", case_root)) $fatal(1, "FAIL samp: no +cases given");
    if (!$value$plusargs("rand_gap=%d", rand_gap)) rand_gap = 20;
    keccak_pace = $test$plusargs("keccak_pace");
    en_gap = $test$plusargs("en_gap");
    no_gaps = $test$plusargs("no_gaps") || keccak_pace;
    key_cases = 0;
    word_runs = 0;
    chunk_cases = 0;
    be_cases = 0;
    pad_odd_cases = 0;
    timing_pairs = 0;
    one_cases = 0;
    one_from_clear = 0;
    from_clear = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    check_reset_state();
    en_run = 1'b1;
    fd = $fopen({case_root, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL samp: no case list in %s", case_root);
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      // the first case is also cut short once, mid-way, before it runs in full
      if (cases == 0) run_case({case_root, "/", name}, 700, 1'b1);
      run_case({case_root, "/", name}, 0, cases[0]);
      cases++;
    end
    $fclose(fd);
    if (cases == 0) $fatal(1, "FAIL samp: empty case list");
    if (key_cases != 0 && (refills == 0 || compactions == 0))
      $fatal(
          1, "FAIL samp: refills %0d, compactions %0d, both paths must run", refills, compactions
      );
    $display("blocks squeezed after the check began %0d, of them at the first open slot %0d",
             refills, compactions);
    if (no_gaps && timing_pairs == 0) $fatal(1, "FAIL samp: no two word mode cases to time");
    if (word_runs != 0 && port_holds == 0)
      $fatal(1, "FAIL samp: no word mode store met the check at the ram port");
    $display("word mode stores that held the check %0d", port_holds);
    if (chunk_cases != 0 && (chunk_fills == 0 || chunk_drops == 0 || key_skips == 0))
      $fatal(
          1,
          "FAIL samp: chunk fills %0d, drops %0d, skips %0d, all must occur",
          chunk_fills,
          chunk_drops,
          key_skips
      );
    if (pad_odd_cases != 0 && word_skips == 0)
      $fatal(1, "FAIL samp: no padded vector skipped the upper half of its last word");
    $display(
        "chunk fills %0d, samples dropped at a vector start %0d, skips %0d and %0d, be cases %0d",
        chunk_fills, chunk_drops, key_skips, word_skips, be_cases);
    // a weight one bank right after a clear meets the compare registers in their cleared state
    if (one_cases != 0 && one_from_clear == 0)
      $fatal(1, "FAIL samp: no weight one case started from a clear");
    if (en_gap && en_low == 0) $fatal(1, "FAIL samp: the unit enable never dropped");
    if (errors != 0) $fatal(1, "FAIL samp: %0d mismatches", errors);
    $display("PASS samp: %0d cases", cases);
    $finish;
  end

endmodule
