module dpk_rs_inc
  import dpk_gf_pkg::*;
  import dpk_rs_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                en_i,
    input  logic                clear_i,
    input  gf_t                 k0_i,
    input  gf_t                 k1_i,
    input  logic [IncRandW-1:0] rand_i,
    output gf_t                 inc0_o,
    output gf_t                 inc1_o
);

  // ripple carries, one registered gadget a bit; the input must stay put for GfW - 2 cycles
  logic [GfW-1:0] carry0, carry1;

  assign carry0[0] = 1'b1;
  assign carry1[0] = 1'b0;
  assign carry0[1] = k0_i[0];
  assign carry1[1] = k1_i[0];

  for (genvar i = 2; i < GfW; i++) begin : gen_carry
    dpk_hpc3_and #(
        .Width(1)
    ) u_carry (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .clear_i(clear_i),
        .a0_i   (carry0[i-1]),
        .a1_i   (carry1[i-1]),
        .b0_i   (k0_i[i-1]),
        .b1_i   (k1_i[i-1]),
        .rand_i (rand_i[2*(i-2)+:2]),
        .q0_o   (carry0[i]),
        .q1_o   (carry1[i])
    );
  end

  assign inc0_o = k0_i ^ carry0;
  assign inc1_o = k1_i ^ carry1;

endmodule
