module dpk_host_param_check
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             job_param_start_i,
    input logic [ParamWords-1:0][WordW-1:0] job_param_words_i,
    input logic [     LaneW-1:0]            job_param_lanes_log2_i,
    input logic                             job_param_hiding_i,

    output logic       param_job_done_o,
    output logic       param_job_error_o,
    output dpk_param_t param_job_param_o
);

  localparam int unsigned ProductW = 40;

  // fields
  logic [WordW-1:0] word0, word1, word2, word3, word12, word13, word14, word15;
  logic [NW-1:0] n, l;
  logic [7:0] omega, omega_r, n1, k, delta, rm_dup, field_poly;
  logic [5:0] seed_bytes, sigma_field;
  logic [23:0] n_mu, threshold;
  logic [GenPolyBytes*8-1:0] gen_poly;
  logic [WordCountW-1:0] m;

  assign word0 = job_param_words_i[0];
  assign word1 = job_param_words_i[1];
  assign word2 = job_param_words_i[2];
  assign word3 = job_param_words_i[3];
  assign word12 = job_param_words_i[12];
  assign word13 = job_param_words_i[13];
  assign word14 = job_param_words_i[14];
  assign word15 = job_param_words_i[15];
  assign n = word0[15:0];
  assign omega = word0[23:16];
  assign omega_r = word0[31:24];
  assign l = word0[47:32];
  assign n_mu = word1[23:0];
  assign threshold = word1[55:32];
  assign n1 = word2[7:0];
  assign k = word2[15:8];
  assign delta = word2[23:16];
  assign rm_dup = word2[31:24];
  assign field_poly = word2[39:32];
  assign sigma_field = word2[45:40];
  assign seed_bytes = word13[53:48];
  assign gen_poly = job_param_words_i[11:4];
  assign m = words_of_bits(n);

  dpk_layout_t layout;
  assign layout = '{
          hash_h: word12[15:0],
          hash_g: word12[31:16],
          hash_j: word12[47:32],
          dom_first_i: word12[48],
          dom_first_xof: word12[49],
          off_seed_ek: word13[15:0],
          off_s: word13[31:16],
          ek_bytes: word13[47:32],
          seed_bytes: seed_bytes,
          sigma_bytes: (sigma_field == '0) ? seed_bytes : sigma_field,
          salt_bytes: word13[60:56],
          off_seed_dk: word14[15:0],
          off_sigma: word14[31:16],
          off_seed_kem: word14[47:32],
          dk_bytes: word14[63:48],
          off_u: word15[15:0],
          off_v: word15[31:16],
          off_salt: word15[47:32],
          ct_bytes: word15[63:48]
      };

  assign param_job_param_o = '{
          n: n,
          m: m,
          n_tail: n[5:0],
          omega: omega,
          omega_r: omega_r,
          l: l,
          l_words: words_of_bits(l),
          n_mu: n_mu,
          threshold: threshold,
          n1: n1,
          k: k,
          delta: delta[5:0],
          rm_dup: rm_dup,
          field_poly: field_poly,
          gen_poly: gen_poly,
          dom_g: word3[7:0],
          dom_h: word3[15:8],
          dom_i: word3[23:16],
          dom_j: word3[31:24],
          dom_xof: word3[39:32],
          layout: layout,
          conf: '{
              hash_sha3: word3[44:40],
              hash_rate72: word3[52:48],
              ks_std: word2[48],
              fw_be: word2[49],
              fw_chunk: word2[50],
              fwr_pad: word2[51]
          },
          lanes_log2: job_param_lanes_log2_i,
          hiding: job_param_hiding_i
      };

  // products
  logic barrett_busy, length_busy, running_q, finish;
  logic [ProductW-1:0] barrett_product;
  logic [15:0] length_product;

  dpk_host_mul #(
      .AWidth(24),
      .BWidth(NW)
  ) u_barrett_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (job_param_start_i),
      .a_i      (n_mu),
      .b_i      (n),
      .busy_o   (barrett_busy),
      .product_o(barrett_product)
  );

  dpk_host_mul #(
      .AWidth(8),
      .BWidth(8)
  ) u_length_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (job_param_start_i),
      .a_i      (n1),
      .b_i      (rm_dup),
      .busy_o   (length_busy),
      .product_o(length_product)
  );

  assign finish = running_q && !barrett_busy && !length_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else if (job_param_start_i || finish) running_q <= job_param_start_i;
  end

  // checks
  logic [ProductW:0] barrett_next;
  logic [22:0] code_length;
  logic [GenPolyBytes-1:0] gen_spare_nonzero;
  logic [8:0] gen_used;
  logic [9:0] rs_length;
  logic bad_n, bad_barrett, bad_weights, bad_lengths, bad_code, bad_poly, bad_reserved, bad_hiding;

  assign barrett_next = {1'b0, barrett_product} + (ProductW + 1)'(n);
  assign code_length = {length_product, 7'b0};
  assign gen_used = {delta, 1'b0};
  assign rs_length = 10'(k) + 10'(gen_used);

  for (genvar j = 0; j < GenPolyBytes; j++) begin : gen_spare
    assign gen_spare_nonzero[j] = (9'(j) >= gen_used) && (gen_poly[8*j+:8] != '0);
  end

  assign bad_n = n < NW'(NMin);
  assign bad_barrett = (barrett_product > ProductW'(ThresholdLimit)) ||
      (barrett_next <= (ProductW + 1)'(ThresholdLimit)) ||
      (barrett_product != ProductW'(threshold));
  assign bad_weights = (omega == '0) || (10'({omega, 1'b0}) + 10'(SpareCoefs) > 10'(CoefBudget)) ||
      (omega_r == '0) || (11'(omega_r) * 11'd3 > 11'(CoefBudget));
  assign bad_lengths = (l == '0) || (l > n) || (23'(l) != code_length);
  assign bad_code = (n1 > 8'(N1Max)) || (delta == '0) || (delta > 8'(DeltaMax)) ||
      (10'(n1) != rs_length) || (k == '0) || (k > 8'(MessageMaxBytes)) || (rm_dup == '0);
  assign bad_poly = !field_poly[0] || (gen_poly[7:0] == '0) || (gen_spare_nonzero != '0);
  assign bad_reserved = (word0[63:48] != '0) || (word1[31:24] != '0) || (word1[63:56] != '0) ||
      (word2[63:52] != '0) || (word2[47:46] != '0) || (word3[63:53] != '0) ||
      (word3[47:45] != '0) || (word12[63:50] != '0) || (word13[55:54] != '0) ||
      (word13[63:61] != '0);
  assign bad_hiding = job_param_hiding_i && (m < WordCountW'(HidingMinWords));

  // layout, two register stages that settle long before the products finish
  logic bad_layout_q;

  dpk_host_layout_check u_layout_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_layout_en_i   (running_q),
      .job_layout_i      (layout),
      .job_layout_n_i    (n),
      .job_layout_l_i    (l),
      .layout_job_error_o(bad_layout_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) param_job_error_o <= 1'b0;
    else if (finish)
      param_job_error_o <= bad_n || bad_barrett || bad_weights || bad_lengths || bad_code ||
          bad_poly || bad_reserved || bad_hiding || bad_layout_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) param_job_done_o <= 1'b0;
    else if (finish || param_job_done_o) param_job_done_o <= finish;
  end

endmodule
