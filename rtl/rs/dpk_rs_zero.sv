module dpk_rs_zero
  import dpk_gf_pkg::*;
  import dpk_rs_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 en_i,
    input  logic                 clear_i,
    input  gf_t                  x0_i,
    input  gf_t                  x1_i,
    input  logic [ZeroRandW-1:0] rand_i,
    output logic                 zero0_o,
    output logic                 zero1_o
);

  logic [3:0] pair0, pair1;
  logic [1:0] quad0, quad1;

  // and of the inverted bits, inverting share 0 only
  dpk_hpc3_and #(
      .Width(4)
  ) u_pair (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .clear_i(clear_i),
      .a0_i   (~{x0_i[6], x0_i[4], x0_i[2], x0_i[0]}),
      .a1_i   ({x1_i[6], x1_i[4], x1_i[2], x1_i[0]}),
      .b0_i   (~{x0_i[7], x0_i[5], x0_i[3], x0_i[1]}),
      .b1_i   ({x1_i[7], x1_i[5], x1_i[3], x1_i[1]}),
      .rand_i (rand_i[7:0]),
      .q0_o   (pair0),
      .q1_o   (pair1)
  );

  dpk_hpc3_and #(
      .Width(2)
  ) u_quad (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .clear_i(clear_i),
      .a0_i   ({pair0[2], pair0[0]}),
      .a1_i   ({pair1[2], pair1[0]}),
      .b0_i   ({pair0[3], pair0[1]}),
      .b1_i   ({pair1[3], pair1[1]}),
      .rand_i (rand_i[11:8]),
      .q0_o   (quad0),
      .q1_o   (quad1)
  );

  dpk_hpc3_and #(
      .Width(1)
  ) u_all (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .clear_i(clear_i),
      .a0_i   (quad0[0]),
      .a1_i   (quad1[0]),
      .b0_i   (quad0[1]),
      .b1_i   (quad1[1]),
      .rand_i (rand_i[13:12]),
      .q0_o   (zero0_o),
      .q1_o   (zero1_o)
  );

endmodule
