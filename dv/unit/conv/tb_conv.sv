module tb_conv;

  import dpk_pkg::*;
  import dpk_conv_pkg::*;

  localparam int unsigned Count = 3000;
  localparam int unsigned FullA2BW = 48;

  logic clk, rst_n;
  logic en, clear, adv;
  dpk_param_t param;
  dpk_submodn_req_t submodn_req;
  dpk_submodn_rsp_t submodn_rsp;
  logic [RandMulAuxW-1:0] submodn_rand;
  logic submodn_stall;
  logic [15:0] submodn_expect[$];
  int submodn_seen, submodn_sent, submodn_gap;
  logic [ConvRandW-1:0] conv_rand;
  dpk_conv_b2a_in_t b2a_in0, b2a_in1;
  dpk_conv_b2a_out_t b2a_out0, b2a_out1;
  dpk_conv_red_in_t red_in0, red_in1;
  dpk_conv_red_out_t red_out0, red_out1;

  dpk_conv dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .seq_conv_en_i          (en),
      .seq_conv_clear_i       (clear),
      .seq_all_param_i        (param),
      .mul_conv_submodn_i     (submodn_req),
      .mul_conv_submodn_rand_i(submodn_rand),
      .mul_conv_stall_i       (submodn_stall),
      .conv_mul_submodn_o     (submodn_rsp),
      .samp_conv_adv_i        (adv),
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

  // a full-width converter alone, with its own stalls
  logic a2b_adv, a2b_in_valid, a2b_out_valid;
  logic [FullA2BW-1:0] a2b_in0, a2b_in1, a2b_out0, a2b_out1;
  logic [2*FullA2BW-1:0] a2b_rand;

  dpk_conv_a2b #(
      .Width(FullA2BW)
  ) u_a2b (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .en_i        (a2b_adv),
      .clear_i     (1'b0),
      .in_valid_i  (a2b_in_valid),
      .in_arith0_i (a2b_in0),
      .in_arith1_i (a2b_in1),
      .rand_i      (a2b_rand),
      .out_valid_o (a2b_out_valid),
      .out_share0_o(a2b_out0),
      .out_share1_o(a2b_out1)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // models
  logic [31:0] b2a_expect[$];
  logic [15:0] red_expect[$];
  logic [47:0] a2b_expect[$];
  int b2a_seen, red_seen, a2b_seen, errors;
  logic watching;
  int   b2a_carry_seen[2];

  function automatic logic [31:0] rand32();
    return $urandom();
  endfunction

  // each stimulus in its own cycle, only on advance
  initial
    forever begin
      @(posedge clk);
      if (rst_n && en && watching) begin
        if (adv && b2a_out0.valid) begin
          logic [31:0] expect_value;
          logic low_carry;
          logic [32:0] word_sum;
          expect_value = b2a_expect.pop_front();
          low_carry = 1'((25'(b2a_out0.arith[23:0]) + 25'(b2a_out1.arith[23:0])) >> 24);
          word_sum = 33'(b2a_out0.arith) + 33'(b2a_out1.arith);
          if (word_sum[31:0] != expect_value) begin
            errors++;
            $error("b2a %0d: shares add to %h, expected %h", b2a_seen, word_sum[31:0],
                   expect_value);
          end
          if (b2a_out1.valid != 1'b1) begin
            errors++;
            $error("b2a %0d: share domains out of step", b2a_seen);
          end
          if ((b2a_out0.carry_sample ^ b2a_out1.carry_sample) != low_carry) begin
            errors++;
            $error("b2a %0d: sample carry wrong", b2a_seen);
          end
          if ((b2a_out0.carry_word ^ b2a_out1.carry_word) != word_sum[32]) begin
            errors++;
            $error("b2a %0d: word carry wrong", b2a_seen);
          end
          b2a_carry_seen[low_carry]++;
          b2a_seen++;
        end
        if (adv && red_out0.valid) begin
          logic [15:0] expect_index;
          expect_index = red_expect.pop_front();
          if (red_out1.valid != 1'b1) begin
            errors++;
            $error("reduce %0d: share domains out of step", red_seen);
          end
          if ((red_out0.index ^ red_out1.index) != expect_index) begin
            errors++;
            $error("reduce %0d: got %0d expected %0d", red_seen, red_out0.index ^ red_out1.index,
                   expect_index);
          end
          red_seen++;
        end
      end
      if (rst_n && en && watching && !submodn_stall && submodn_rsp.valid) begin
        logic [15:0] expect_value;
        expect_value = submodn_expect.pop_front();
        if (submodn_rsp.sa0 != expect_value) begin
          errors++;
          $error("submodn %0d: got %0d expected %0d", submodn_seen, submodn_rsp.sa0, expect_value);
        end
        submodn_seen++;
      end
      if (rst_n && en && watching && !submodn_rsp.valid && submodn_rsp.sa0 != '0) begin
        errors++;
        $error("submodn: unmasking register not cleared between results");
      end
      if (rst_n && a2b_adv && a2b_out_valid) begin
        logic [47:0] expect_value;
        expect_value = a2b_expect.pop_front();
        if ((a2b_out0 ^ a2b_out1) != expect_value) begin
          errors++;
          $error("a2b %0d: got %h expected %h", a2b_seen, a2b_out0 ^ a2b_out1, expect_value);
        end
        a2b_seen++;
      end
    end

  int b2a_sent, red_sent, a2b_sent;
  int unsigned n, n_mu;

  task automatic drive_cycle();
    logic [31:0] x, share0;
    logic [23:0] e;
    adv = ($urandom_range(0, 9) < 7);
    a2b_adv = ($urandom_range(0, 9) < 6);
    for (int k = 0; k < int'(ConvRandW); k++) conv_rand[k] = 1'($urandom());
    a2b_rand = {$urandom(), $urandom(), $urandom()};
    b2a_in0 = '0;
    b2a_in1 = '0;
    red_in0 = '0;
    red_in1 = '0;
    a2b_in_valid = 1'b0;
    a2b_in0 = '0;
    a2b_in1 = '0;
    if (adv && b2a_sent < Count && $urandom_range(0, 3) != 0) begin
      x = (b2a_sent % 3 == 0) ? {8'h0, rand32() [23:0]} : rand32();
      share0 = rand32();
      b2a_in0 = '{valid: 1'b1, value: share0};
      b2a_in1 = '{valid: 1'b1, value: share0 ^ x};
      b2a_expect.push_back(x);
      b2a_sent++;
    end
    if (adv && red_sent < Count && $urandom_range(0, 3) != 0) begin
      logic [15:0] a0, a1;
      logic carry;
      logic [15:0] value;
      a0 = 16'($urandom_range(0, n - 1));
      a1 = 16'($urandom_range(0, n - 1));
      carry = 1'($urandom_range(0, 1));
      e = 24'((1 << 24) - n * n_mu);
      value = 16'((32'(a0) + 32'(a1) + 4 * n - (carry ? 32'(e) : 0)) % n);
      red_in0 = '{valid: 1'b1, arith: 48'(a0), carry: 1'($urandom_range(0, 1))};
      red_in1 = '{valid: 1'b1, arith: 48'(a1), carry: 1'b0};
      red_in1.carry = red_in0.carry ^ carry;
      red_expect.push_back(value);
      red_sent++;
    end
    if (a2b_adv && a2b_sent < Count && $urandom_range(0, 3) != 0) begin
      a2b_in_valid = 1'b1;
      a2b_in0 = {rand32() [15:0], rand32()};
      a2b_in1 = {rand32() [15:0], rand32()};
      a2b_expect.push_back(a2b_in0 + a2b_in1);
      a2b_sent++;
    end
    // bursts of requests an even number of unstalled cycles apart
    submodn_rand  = 17'($urandom());
    submodn_stall = ($urandom_range(0, 9) < 2);
    submodn_req   = '0;
    if (!submodn_stall) begin
      if (submodn_gap > 0) begin
        submodn_gap--;
      end else if (submodn_sent < Count) begin
        logic [15:0] s_value, sa1, mask;
        s_value = 16'($urandom_range(0, n - 1));
        sa1 = 16'($urandom_range(0, n - 1));
        mask = 16'($urandom());
        submodn_req = '{valid: 1'b1, share0: mask, share1: mask ^ s_value, sa1: sa1};
        submodn_expect.push_back(16'((32'(s_value) + n - 32'(sa1)) % n));
        submodn_sent++;
        // even spacing inside a burst, or a pause long enough to drain the pipeline
        submodn_gap = ($urandom_range(0, 15) == 0) ? 79 : ($urandom_range(0, 3) == 0) ? 3 : 1;
      end
    end
  endtask

  task automatic run_batch();
    int timeout;
    b2a_seen = 0;
    red_seen = 0;
    a2b_seen = 0;
    submodn_seen = 0;
    b2a_sent = 0;
    red_sent = 0;
    a2b_sent = 0;
    submodn_sent = 0;
    timeout = 0;
    while ((b2a_seen < Count || red_seen < Count || a2b_seen < Count || submodn_seen < Count) &&
           timeout < 100000) begin
      @(negedge clk);
      drive_cycle();
      timeout++;
    end
    if (b2a_seen != Count || red_seen != Count || a2b_seen != Count)
      $fatal(
          1,
          "FAIL conv: results missing (b2a %0d, reduce %0d, a2b %0d)",
          b2a_seen,
          red_seen,
          a2b_seen
      );
  endtask

  task automatic idle_inputs();
    adv = 1'b1;
    a2b_adv = 1'b0;
    b2a_in0 = '0;
    b2a_in1 = '0;
    red_in0 = '0;
    red_in1 = '0;
    a2b_in_valid = 1'b0;
    submodn_req = '0;
    submodn_stall = 1'b0;
  endtask

  // a clear with every pipeline holding values: none of them comes out afterwards
  task automatic clear_in_flight();
    watching = 1'b0;
    b2a_sent = 0;
    red_sent = 0;
    submodn_sent = 0;
    submodn_gap = 0;
    a2b_sent = Count;
    repeat (80) begin
      @(negedge clk);
      drive_cycle();
    end
    @(negedge clk);
    idle_inputs();
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    b2a_expect.delete();
    red_expect.delete();
    submodn_expect.delete();
    repeat (100) begin
      if (b2a_out0.valid || b2a_out1.valid || b2a_out0.arith != '0 ||
          red_out0.valid || red_out1.valid || submodn_rsp.valid || submodn_rsp.sa0 != '0) begin
        errors++;
        $error("conv: output after a clear");
      end
      @(negedge clk);
    end
    watching = 1'b1;
  endtask

  initial begin
    errors = 0;
    watching = 1'b1;
    b2a_carry_seen = '{0, 0};
    submodn_req = '0;
    submodn_rand = '0;
    submodn_stall = 1'b0;
    submodn_gap = 0;
    param = '0;
    n = 17669;
    void'($value$plusargs("n=%d", n));
    n_mu = (1 << 24) / n;
    param.n = 16'(n);
    param.n_mu = 24'(n_mu);
    param.threshold = 24'(n * n_mu);
    en = 1'b0;
    clear = 1'b0;
    adv = 1'b0;
    a2b_adv = 1'b0;
    conv_rand = '0;
    a2b_rand = '0;
    b2a_in0 = '0;
    b2a_in1 = '0;
    red_in0 = '0;
    red_in1 = '0;
    a2b_in_valid = 1'b0;
    a2b_in0 = '0;
    a2b_in1 = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    en = 1'b1;
    run_batch();

    // the unit converts as before once a clear has emptied it
    clear_in_flight();
    run_batch();

    if (b2a_carry_seen[0] == 0 || b2a_carry_seen[1] == 0)
      $fatal(1, "FAIL conv: sample carry never exercised both ways");
    if (errors != 0) $fatal(1, "FAIL conv: %0d mismatches", errors);
    $display(
        "PASS conv: n %0d, %0d b2a, %0d reductions, %0d a2b, %0d submodn with stalls, twice with a clear between",
        n, b2a_seen, red_seen, a2b_seen, submodn_seen);
    $finish;
  end

endmodule
