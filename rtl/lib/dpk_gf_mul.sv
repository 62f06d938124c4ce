module dpk_gf_mul
  import dpk_gf_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    en_i,
    input  logic                    clear_i,
    input  gf_red_t                 red_i,
    input  gf_t                     a0_i,
    input  gf_t                     a1_i,
    input  gf_t                     b0_i,
    input  gf_t                     b1_i,
    input  logic    [2*GfW*GfW-1:0] rand_i,
    output gf_t                     q0_o,
    output gf_t                     q1_o
);

  localparam int unsigned Terms = GfW * GfW;

  logic [Terms-1:0] term_a0, term_a1, term_b0, term_b1;
  logic [Terms-1:0] term0, term1;
  logic [GfProdW-1:0] prod0, prod1;
  gf_t q0_q, q1_q;

  // partial products a_i b_j, bit 8i + j
  for (genvar i = 0; i < GfW; i++) begin : gen_row
    for (genvar j = 0; j < GfW; j++) begin : gen_col
      assign term_a0[GfW*i+j] = a0_i[i];
      assign term_a1[GfW*i+j] = a1_i[i];
      assign term_b0[GfW*i+j] = b0_i[j];
      assign term_b1[GfW*i+j] = b1_i[j];
    end
  end

  dpk_hpc3_and #(
      .Width(Terms)
  ) u_and (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .clear_i(clear_i),
      .a0_i   (term_a0),
      .a1_i   (term_a1),
      .b0_i   (term_b0),
      .b1_i   (term_b1),
      .rand_i (rand_i),
      .q0_o   (term0),
      .q1_o   (term1)
  );

  // sharewise sum by degree
  always_comb begin
    prod0 = '0;
    prod1 = '0;
    for (int i = 0; i < GfW; i++) begin
      for (int j = 0; j < GfW; j++) begin
        prod0[i+j] ^= term0[GfW*i+j];
        prod1[i+j] ^= term1[GfW*i+j];
      end
    end
  end

  // sharewise reduction, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q0_q <= '0;
      q1_q <= '0;
    end else if (en_i || clear_i) begin
      q0_q <= clear_i ? '0 : gf_reduce(prod0, red_i);
      q1_q <= clear_i ? '0 : gf_reduce(prod1, red_i);
    end
  end

  assign q0_o = q0_q;
  assign q1_o = q1_q;

endmodule
