module dpk_conv
  import dpk_pkg::*;
  import dpk_conv_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 seq_conv_en_i,
    input  logic                                 seq_conv_clear_i,
    input  dpk_param_t                           seq_all_param_i,
    input  dpk_submodn_req_t                     mul_conv_submodn_i,
    input  logic              [SubModNRandW-1:0] mul_conv_submodn_rand_i,
    input  logic                                 mul_conv_stall_i,
    output dpk_submodn_rsp_t                     conv_mul_submodn_o,
    input  logic                                 samp_conv_adv_i,
    input  logic              [   ConvRandW-1:0] samp_conv_rand_i,
    input  dpk_conv_b2a_in_t                     samp_conv_b2a0_i,
    input  dpk_conv_b2a_in_t                     samp_conv_b2a1_i,
    output dpk_conv_b2a_out_t                    conv_samp_b2a0_o,
    output dpk_conv_b2a_out_t                    conv_samp_b2a1_o,
    input  dpk_conv_red_in_t                     samp_conv_red0_i,
    input  dpk_conv_red_in_t                     samp_conv_red1_i,
    output dpk_conv_red_out_t                    conv_samp_red0_o,
    output dpk_conv_red_out_t                    conv_samp_red1_o
);

  logic conv_clear, submodn_en, samp_en;
  logic unused_param;

  assign unused_param = ^seq_all_param_i;

  assign conv_clear = seq_conv_en_i && seq_conv_clear_i;
  assign submodn_en = seq_conv_en_i && !mul_conv_stall_i;
  assign samp_en = seq_conv_en_i && samp_conv_adv_i;

  // submodn for the multiplier, timed by the package latency
  if (SubModNLatency != submodn_latency(SubModNW)) begin : g_latency_mismatch
    $error("SubModN latency differs from the package value");
  end

  logic submodn_valid;
  logic [NW-1:0] submodn_sa0;

  dpk_conv_submodn #(
      .Width(SubModNW)
  ) u_submodn (
      .clk_i,
      .rst_ni,
      .en_i        (submodn_en),
      .clear_i     (conv_clear),
      .n_i         (seq_all_param_i.n),
      .req_valid_i (mul_conv_submodn_i.valid),
      .req_share0_i(mul_conv_submodn_i.share0),
      .req_share1_i(mul_conv_submodn_i.share1),
      .req_sa1_i   (mul_conv_submodn_i.sa1),
      .rand_i      (mul_conv_submodn_rand_i),
      .rsp_valid_o (submodn_valid),
      .rsp_sa0_o   (submodn_sa0)
  );

  assign conv_mul_submodn_o.valid = submodn_valid;
  assign conv_mul_submodn_o.sa0   = submodn_sa0;

  // randomness slices
  logic [B2ARandW-1:0] b2a_rand;
  logic [A2BRandW-1:0] a2b_rand;
  logic [ReduceRandW-1:0] reduce_rand;

  assign b2a_rand = samp_conv_rand_i[B2ARandW-1:0];
  assign a2b_rand = samp_conv_rand_i[B2ARandW+:A2BRandW];
  assign reduce_rand = samp_conv_rand_i[B2ARandW+A2BRandW+:ReduceRandW];

  // boolean to arithmetic
  logic b2a_valid;
  logic [B2AW-1:0] b2a_arith0, b2a_arith1;
  logic b2a_tap0, b2a_tap1, b2a_carry0, b2a_carry1;

  dpk_conv_b2a #(
      .Width   (B2AW),
      .CarryTap(SampleW)
  ) u_b2a (
      .clk_i,
      .rst_ni,
      .en_i        (samp_en),
      .clear_i     (conv_clear),
      .in_valid_i  (samp_conv_b2a0_i.valid),
      .in_share0_i (samp_conv_b2a0_i.value),
      .in_share1_i (samp_conv_b2a1_i.value),
      .rand_i      (b2a_rand),
      .out_valid_o (b2a_valid),
      .out_arith0_o(b2a_arith0),
      .out_arith1_o(b2a_arith1),
      .out_tap0_o  (b2a_tap0),
      .out_tap1_o  (b2a_tap1),
      .out_carry0_o(b2a_carry0),
      .out_carry1_o(b2a_carry1)
  );

  logic unused_b2a_valid;

  assign unused_b2a_valid = samp_conv_b2a1_i.valid;

  assign conv_samp_b2a0_o = '{
          valid: b2a_valid,
          arith: b2a_arith0,
          carry_sample: b2a_tap0,
          carry_word: b2a_carry0
      };
  assign conv_samp_b2a1_o = '{
          valid: b2a_valid,
          arith: b2a_arith1,
          carry_sample: b2a_tap1,
          carry_word: b2a_carry1
      };

  // arithmetic to boolean
  logic a2b_valid;
  logic [A2BW-1:0] a2b_share0, a2b_share1;
  logic a2b_carry0, a2b_carry1;

  dpk_conv_a2b #(
      .Width(A2BW)
  ) u_a2b (
      .clk_i,
      .rst_ni,
      .en_i        (samp_en),
      .clear_i     (conv_clear),
      .in_valid_i  (samp_conv_red0_i.valid),
      .in_arith0_i (samp_conv_red0_i.arith),
      .in_arith1_i (samp_conv_red1_i.arith),
      .rand_i      (a2b_rand),
      .out_valid_o (a2b_valid),
      .out_share0_o(a2b_share0),
      .out_share1_o(a2b_share1)
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(A2BLatency)
  ) u_a2b_carry0 (
      .clk_i,
      .rst_ni,
      .en_i   (samp_en),
      .clear_i(conv_clear),
      .data_i (samp_conv_red0_i.carry),
      .data_o (a2b_carry0)
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(A2BLatency)
  ) u_a2b_carry1 (
      .clk_i,
      .rst_ni,
      .en_i   (samp_en),
      .clear_i(conv_clear),
      .data_i (samp_conv_red1_i.carry),
      .data_o (a2b_carry1)
  );

  // carry error and final reduction
  logic [23:0] carry_error;
  logic [NW-1:0] index0, index1;
  logic red_valid;
  logic unused_red;

  assign carry_error = 24'(25'h100_0000 - 25'(seq_all_param_i.threshold));

  dpk_conv_reduce #(
      .Width (ReduceW),
      .IndexW(NW),
      .ErrorW(24)
  ) u_reduce (
      .clk_i,
      .rst_ni,
      .en_i    (samp_en),
      .clear_i (conv_clear),
      .n_i     (seq_all_param_i.n),
      .error_i (carry_error),
      .sum0_i  (a2b_share0[ReduceW-1:0]),
      .sum1_i  (a2b_share1[ReduceW-1:0]),
      .carry0_i(a2b_carry0),
      .carry1_i(a2b_carry1),
      .rand_i  (reduce_rand),
      .index0_o(index0),
      .index1_o(index1)
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(ReduceLatency)
  ) u_red_valid (
      .clk_i,
      .rst_ni,
      .en_i   (samp_en),
      .clear_i(conv_clear),
      .data_i (a2b_valid),
      .data_o (red_valid)
  );

  assign unused_red = samp_conv_red1_i.valid;

  assign conv_samp_red0_o = '{valid: red_valid, index: index0};
  assign conv_samp_red1_o = '{valid: red_valid, index: index1};

endmodule
