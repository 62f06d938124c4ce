module tb_conv_submodn;

  localparam int unsigned Width = 4;
  localparam int unsigned RandW = Width + 1;
  localparam int unsigned RandPerConv = 2 * Width;
  localparam int unsigned Values = 1 << Width;
  localparam int unsigned RefCount = 1 << RandPerConv;
  localparam int unsigned MulCount = 1 << RandPerConv;
  localparam int unsigned ConvPerCombo = RefCount * MulCount;

  logic clk, rst_n;
  logic req_valid;
  logic [Width-1:0] req_share0, req_share1, req_sa1, n;
  logic [RandW-1:0] rand_bits;
  logic rsp_valid;
  logic [Width-1:0] rsp_sa0;

  dpk_conv_submodn #(
      .Width(Width)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .en_i(1'b1),
      .clear_i(1'b0),
      .n_i(n),
      .req_valid_i(req_valid),
      .req_share0_i(req_share0),
      .req_share1_i(req_share1),
      .req_sa1_i(req_sa1),
      .rand_i(rand_bits),
      .rsp_valid_o(rsp_valid),
      .rsp_sa0_o(rsp_sa0)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // de bruijn sequence of order 4 over pairs of blinding bits
  logic [1:0] debruijn[MulCount];

  function automatic void build_debruijn();
    bit seen[MulCount];
    int unsigned window;
    window = 0;
    foreach (seen[k]) seen[k] = 1'b0;
    seen[0] = 1'b1;
    for (int k = 0; k < int'(MulCount); k++) begin
      debruijn[k] = 2'd0;
      for (int symbol = 3; symbol >= 0; symbol--) begin
        int unsigned next;
        next = ((window << 2) | symbol) & (MulCount - 1);
        if (!seen[next] || (k == int'(MulCount) - 1 && symbol == 0)) begin
          debruijn[k] = symbol[1:0];
          seen[next] = 1'b1;
          window = next;
          break;
        end
      end
    end
  endfunction

  // combination tables
  int unsigned combo_count;
  int unsigned modulus;
  int unsigned combo_n[$], combo_s0[$], combo_s1[$], combo_sa1[$];

  function automatic logic blinding_bit(input longint cycle);
    longint slot;
    if (cycle[0]) begin
      slot = (cycle - 1) / 2;
      return (slot < 0) ? 1'b0 : debruijn[slot[7:0]][0];
    end
    slot = cycle / 2 - longint'(Width) - 1;
    return (slot < 0) ? 1'b0 : debruijn[slot[7:0]][1];
  endfunction

  function automatic logic refresh_bit(input longint cycle, input int unsigned bit_index,
                                       input longint conversions);
    longint conv;
    int unsigned ref_bit;
    if (!cycle[0]) begin
      conv = (cycle - 2 * longint'(bit_index)) / 2;
      ref_bit = bit_index;
    end else begin
      conv = (cycle - 1 - 2 * longint'(Width) - 2 * longint'(bit_index)) / 2;
      ref_bit = Width + bit_index;
    end
    if (conv < 0 || conv >= conversions) return 1'b0;
    return conv[8+ref_bit];
  endfunction

  longint cycle;
  longint phase_conv;
  logic   phase_run;
  longint total_conv;
  longint checked;
  int unsigned hist0[Values], hist1[Values];
  int errors;

  initial begin
    build_debruijn();
    if (!$value$plusargs("n=%d", modulus)) $fatal(1, "FAIL submodn: no +n given");
    if ($test$plusargs("spacing")) modulus = 0;
    for (int unsigned s = 0; s < modulus; s++)
    for (int unsigned share0 = 0; share0 < Values; share0++)
    for (int unsigned sa1 = 0; sa1 < modulus; sa1++) begin
      combo_n.push_back(modulus);
      combo_s0.push_back(share0);
      combo_s1.push_back(share0 ^ s);
      combo_sa1.push_back(sa1);
    end
    combo_count = combo_n.size();
    total_conv  = longint'(combo_count) * ConvPerCombo;
    phase_conv  = total_conv;
    $display("combinations %0d, conversions %0d", combo_count, total_conv);
  end

  // stimulus: one conversion every second cycle
  always_comb begin
    longint conv;
    int unsigned combo;
    conv = cycle / 2;
    combo = int'(conv / longint'(ConvPerCombo));
    req_valid = rst_n && phase_run && !cycle[0] && (conv < phase_conv);
    if (combo >= combo_count) combo = combo_count - 1;
    n = Width'(combo_n[combo]);
    req_share0 = req_valid ? Width'(combo_s0[combo]) : '0;
    req_share1 = req_valid ? Width'(combo_s1[combo]) : '0;
    req_sa1 = req_valid ? Width'(combo_sa1[combo]) : '0;
    for (int unsigned i = 0; i < Width; i++) rand_bits[i] = refresh_bit(cycle, i, phase_conv);
    rand_bits[Width] = blinding_bit(cycle);
  end

  // results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle   <= 0;
      checked <= 0;
      errors  <= 0;
      for (int unsigned v = 0; v < Values; v++) begin
        hist0[v] <= 0;
        hist1[v] <= 0;
      end
    end else if (!phase_run) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (dut.result_valid_q) begin
        hist0[dut.result0_q] <= hist0[dut.result0_q] + 1;
        hist1[dut.result1_q] <= hist1[dut.result1_q] + 1;
      end
      if (rsp_valid) begin
        int unsigned combo;
        int unsigned expect_value;
        combo = int'(checked / longint'(ConvPerCombo));
        expect_value = ((combo_s0[combo] ^ combo_s1[combo]) + combo_n[combo] - combo_sa1[combo])
            % combo_n[combo];
        if (rsp_sa0 != Width'(expect_value)) begin
          errors <= errors + 1;
          if (errors < 10)
            $error(
                "conversion %0d: s=%0d sa1=%0d n=%0d got %0d expected %0d",
                checked,
                combo_s0[combo] ^ combo_s1[combo],
                combo_sa1[combo],
                combo_n[combo],
                rsp_sa0,
                expect_value
            );
        end
        if ((checked + 1) % longint'(ConvPerCombo) == 0) begin
          for (int unsigned v = 0; v < Values; v++) begin
            if (hist0[v] != ConvPerCombo / Values || hist1[v] != ConvPerCombo / Values) begin
              errors <= errors + 1;
              if (errors < 10)
                $error(
                    "combination %0d: share histogram not uniform at %0d (%0d, %0d)",
                    combo,
                    v,
                    hist0[v],
                    hist1[v]
                );
            end
            hist0[v] <= 0;
            hist1[v] <= 0;
          end
        end
        checked <= checked + 1;
      end
    end
  end

  // output spacing: the unmasking register returns to zero between results
  logic rsp_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid;
      if (rsp_valid && rsp_valid_q) $fatal(1, "back-to-back unmasked results");
      if (!rsp_valid && rsp_sa0 != '0) $fatal(1, "unmasking register not cleared");
    end
  end

  // full-width instance for request spacing, with 33 unstalled cycles as the case of interest
  localparam int unsigned WideW = 16;
  localparam int unsigned Pass2Gap = 2 * WideW + 1;

  logic wide_mode;
  logic wide_en;
  logic wide_req_valid;
  logic [WideW-1:0] wide_share0, wide_share1, wide_sa1, wide_n;
  logic [WideW:0] wide_rand;
  logic wide_rsp_valid;
  logic [WideW-1:0] wide_rsp_sa0;

  // the whole unit, so that its bound checker sees the requests
  dpk_pkg::dpk_param_t wide_param;
  dpk_pkg::dpk_submodn_req_t wide_req;
  dpk_pkg::dpk_submodn_rsp_t wide_rsp;
  dpk_conv_pkg::dpk_conv_b2a_out_t wide_b2a0, wide_b2a1;
  dpk_conv_pkg::dpk_conv_red_out_t wide_red0, wide_red1;
  logic unused_wide;

  always_comb begin
    wide_param   = '0;
    wide_param.n = wide_n;
  end

  assign wide_req = '{
          valid: wide_req_valid,
          share0: wide_share0,
          share1: wide_share1,
          sa1: wide_sa1
      };

  dpk_conv dut_wide (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .seq_conv_en_i          (1'b1),
      .seq_conv_clear_i       (1'b0),
      .seq_all_param_i        (wide_param),
      .mul_conv_submodn_i     (wide_req),
      .mul_conv_submodn_rand_i(wide_rand),
      .mul_conv_stall_i       (!wide_en),
      .conv_mul_submodn_o     (wide_rsp),
      .samp_conv_adv_i        (1'b0),
      .samp_conv_rand_i       ('0),
      .samp_conv_b2a0_i       ('0),
      .samp_conv_b2a1_i       ('0),
      .conv_samp_b2a0_o       (wide_b2a0),
      .conv_samp_b2a1_o       (wide_b2a1),
      .samp_conv_red0_i       ('0),
      .samp_conv_red1_i       ('0),
      .conv_samp_red0_o       (wide_red0),
      .conv_samp_red1_o       (wide_red1)
  );

  assign wide_rsp_valid = wide_rsp.valid;
  assign wide_rsp_sa0 = wide_rsp.sa0;
  assign unused_wide = ^{wide_b2a0, wide_b2a1, wide_red0, wide_red1};

  int unsigned wide_expect[$];
  int unsigned wide_sent, wide_got, wide_pass2_gaps, wide_errors, wide_held;
  int unsigned wide_gap_count[int unsigned];
  logic wide_rsp_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_held <= 0;
      wide_got <= 0;
      wide_errors <= 0;
      wide_rsp_valid_q <= 1'b0;
    end else if (wide_en) begin
      if (dut_wide.u_submodn.hold_valid_q) wide_held <= wide_held + 1;
      wide_rsp_valid_q <= wide_rsp_valid;
      if (wide_rsp_valid && wide_rsp_valid_q) begin
        wide_errors <= wide_errors + 1;
        $error("wide: back-to-back unmasked results");
      end
      if (wide_rsp_valid) begin
        if (wide_expect.size() == 0) begin
          wide_errors <= wide_errors + 1;
          $error("wide: result with no request");
        end else begin
          int unsigned expect_value;
          expect_value = wide_expect.pop_front();
          if (32'(wide_rsp_sa0) != expect_value) begin
            wide_errors <= wide_errors + 1;
            if (wide_errors < 10)
              $error(
                  "wide conversion %0d: got %0d expected %0d", wide_got, wide_rsp_sa0, expect_value
              );
          end
        end
        wide_got <= wide_got + 1;
      end
    end
  end

  // requests at a drawn number of unstalled cycles apart, stalls in between
  task automatic wide_request(input int unsigned gap);
    int unsigned s, sa1, share0;
    int unsigned unstalled;
    unstalled = 0;
    while (unstalled < gap) begin
      @(negedge clk);
      wide_req_valid = 1'b0;
      wide_share0 = '0;
      wide_share1 = '0;
      wide_sa1 = '0;
      wide_en = ($urandom() % 5) != 0;
      wide_rand = (WideW + 1)'({$urandom(), $urandom()});
      if (wide_en) unstalled++;
    end
    s = $urandom() % 32'(wide_n);
    sa1 = $urandom() % 32'(wide_n);
    share0 = $urandom() % (1 << WideW);
    wide_req_valid = 1'b1;
    wide_share0 = WideW'(share0);
    wide_share1 = WideW'(share0 ^ s);
    wide_sa1 = WideW'(sa1);
    wide_expect.push_back((s + 32'(wide_n) - sa1) % 32'(wide_n));
    wide_sent++;
    if (gap == Pass2Gap) wide_pass2_gaps++;
    if (wide_gap_count.exists(gap)) wide_gap_count[gap]++;
    else wide_gap_count[gap] = 1;
  endtask

  task automatic run_wide(input int unsigned count);
    int unsigned gap;
    int unsigned pick;
    wide_sent = 0;
    wide_pass2_gaps = 0;
    for (int unsigned k = 0; k < count; k++) begin
      // drawn before the case, because Verilator evaluates the selector again for its uniqueness check
      pick = $urandom() % 4;
      unique case (pick)
        0: gap = Pass2Gap;
        1: gap = 2 + $urandom() % 80;
        2: gap = 2 + 2 * ($urandom() % 40);
        default: gap = Pass2Gap + 2 * ($urandom() % 3) - 2;
      endcase
      if (k == 0) gap = 2;
      wide_request(gap);
    end
    wide_request(2);
    @(negedge clk);
    wide_req_valid = 1'b0;
    wide_share0 = '0;
    wide_share1 = '0;
    wide_sa1 = '0;
    wide_en = 1'b1;
    repeat (4 * (4 * WideW + 2)) @(negedge clk);
  endtask

  initial begin
    phase_run = 1'b0;
    wide_mode = $test$plusargs("spacing");
    wide_en = 1'b0;
    wide_req_valid = 1'b0;
    wide_share0 = '0;
    wide_share1 = '0;
    wide_sa1 = '0;
    wide_rand = '0;
    if (!$value$plusargs("n=%d", wide_n)) wide_n = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(posedge clk);
    if (wide_mode) begin
      run_wide(4000);
      if (wide_got != wide_sent || wide_expect.size() != 0)
        $fatal(1, "FAIL submodn spacing: %0d requests, %0d results", wide_sent, wide_got);
      if (wide_pass2_gaps < 100)
        $fatal(
            1, "FAIL submodn spacing: only %0d requests %0d cycles apart", wide_pass2_gaps, Pass2Gap
        );
      if (wide_held == 0) $fatal(1, "FAIL submodn spacing: no request had to wait");
      if (wide_errors != 0) $fatal(1, "FAIL submodn spacing: %0d errors", wide_errors);
      $display(
          "PASS submodn spacing: n %0d, %0d conversions, %0d of them %0d cycles apart, %0d gaps, %0d waited",
          wide_n, wide_got, wide_pass2_gaps, Pass2Gap, wide_gap_count.num(), wide_held);
      $finish;
    end
    #0.5 phase_run = 1'b1;
    wait (checked == total_conv);
    repeat (4) @(posedge clk);
    if (errors != 0) $fatal(1, "FAIL submodn exhaustive: %0d errors", errors);
    $display("PASS submodn exhaustive: n %0d, %0d conversions, %0d combinations", modulus, checked,
             combo_count);
    $finish;
  end

endmodule
