module dpk_cmp_pass
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  init_i,
    input  logic                  take_i,
    input  logic                  adv_i,
    input  logic [        NW-1:0] param_l_i,
    input  logic [        NW-1:0] param_n_i,
    input  logic [WordCountW-1:0] param_l_words_i,
    input  logic [WordCountW-1:0] param_m_i,
    input  logic [     WordW-1:0] acc_data0_i,
    input  logic [     WordW-1:0] acc_data1_i,
    input  logic [     WordW-1:0] ct_data_i,
    input  logic [     StrbW-1:0] ct_strb_i,
    input  logic [ RandPassW-1:0] rand_i,
    output logic                  res0_o,
    output logic                  res1_o
);

  // inverted difference; bytes outside strb enter as a public one
  logic [WordW-1:0] diff0_d, diff1_d, diff0_q, diff1_q;
  logic [StrbW-1:0] strb_q;
  logic [DrainCycles-1:0] valid_q;
  logic stage_en;

  always_comb begin
    diff0_d = '1;
    diff1_d = '0;
    if (take_i) begin
      for (int b = 0; b < int'(StrbW); b++) begin
        if (ct_strb_i[b]) begin
          diff0_d[8*b+:8] = ~(acc_data0_i[8*b+:8] ^ ct_data_i[8*b+:8]);
          diff1_d[8*b+:8] = acc_data1_i[8*b+:8];
        end
      end
    end
  end

  assign stage_en = clear_i || adv_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff0_q <= '0;
      diff1_q <= '0;
      strb_q  <= '0;
      valid_q <= '0;
    end else if (stage_en) begin
      diff0_q <= clear_i ? '0 : diff0_d;
      diff1_q <= clear_i ? '0 : diff1_d;
      strb_q  <= (clear_i || !take_i) ? '0 : ct_strb_i;
      valid_q <= clear_i ? '0 : {valid_q[DrainCycles-2:0], take_i};
    end
  end

  // masked zero test of the word
  logic eq0, eq1;

  dpk_cmp_zero u_zero (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (adv_i),
      .clear_i(clear_i),
      .x0_i   (diff0_q),
      .x1_i   (diff1_q),
      .rand_i (rand_i[RandTreeLsb+:RandTreeW]),
      .all0_o (eq0),
      .all1_o (eq1)
  );

  // masked accumulator; the init ands two public ones, which leaves a fresh sharing of one
  logic acc0, acc1, acc_en, fold;

  assign fold   = adv_i && valid_q[DrainCycles-1];
  assign acc_en = init_i || fold;

  dpk_hpc3_and #(
      .Width(1)
  ) u_acc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (acc_en),
      .clear_i(clear_i),
      .a0_i   (init_i || acc0),
      .a1_i   (!init_i && acc1),
      .b0_i   (init_i || eq0),
      .b1_i   (!init_i && eq1),
      .rand_i (rand_i[RandAccLsb+:RandAccW]),
      .q0_o   (acc0),
      .q1_o   (acc1)
  );

  // expected counts, latched at the init
  logic [PassWordsW-1:0] words_exp_d, words_exp_q;
  logic [PassBytesW-1:0] bytes_exp_d, bytes_exp_q;
  logic [PassBytesW-1:0] bytes_l, bytes_n;

  assign bytes_l = PassBytesW'(param_l_i[NW-1:3]) + PassBytesW'(param_l_i[2:0] != '0);
  assign bytes_n = PassBytesW'(param_n_i[NW-1:3]) + PassBytesW'(param_n_i[2:0] != '0);
  assign words_exp_d = PassWordsW'(param_l_words_i) + PassWordsW'(param_m_i);
  assign bytes_exp_d = bytes_l + bytes_n;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_exp_q <= '0;
      bytes_exp_q <= '0;
    end else if (clear_i || init_i) begin
      words_exp_q <= clear_i ? '0 : words_exp_d;
      bytes_exp_q <= clear_i ? '0 : bytes_exp_d;
    end
  end

  // Bytes count as a word enters the tree and words as its result enters the accumulator, so a
  // drain cut short leaves the word count short.
  logic [PassWordsW-1:0] words_q, words_d;
  logic [PassBytesW-1:0] bytes_q, bytes_d;
  logic [PassBytesW:0] bytes_sum;
  logic [3:0] strb_ones;
  logic bytes_add, count_en;

  always_comb begin
    strb_ones = '0;
    for (int b = 0; b < int'(StrbW); b++) strb_ones += 4'(strb_q[b]);
  end

  assign bytes_add = adv_i && valid_q[0];
  assign bytes_sum = {1'b0, bytes_q} + (PassBytesW + 1)'(strb_ones);
  assign count_en  = clear_i || init_i || fold || bytes_add;

  always_comb begin
    words_d = words_q;
    bytes_d = bytes_q;
    if (fold && (words_q != '1)) words_d = words_q + 1'b1;
    if (bytes_add) bytes_d = bytes_sum[PassBytesW] ? '1 : bytes_sum[PassBytesW-1:0];
    if (clear_i || init_i) begin
      words_d = '0;
      bytes_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      bytes_q <= '0;
    end else if (count_en) begin
      words_q <= words_d;
      bytes_q <= bytes_d;
    end
  end

  // result, forced to a sharing of zero when a count differs
  logic counts_ok;

  assign counts_ok = (words_q == words_exp_q) && (bytes_q == bytes_exp_q);
  assign res0_o = acc0 && counts_ok;
  assign res1_o = acc1 && counts_ok;

endmodule
