module dpk_cmp_zero
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 en_i,
    input  logic                 clear_i,
    input  logic [    WordW-1:0] x0_i,
    input  logic [    WordW-1:0] x1_i,
    input  logic [RandTreeW-1:0] rand_i,
    output logic                 all0_o,
    output logic                 all1_o
);

  // level k halves the word, one gadget stage per cycle
  logic [TreeLevels:0][WordW-1:0] level0, level1;

  assign level0[0] = x0_i;
  assign level1[0] = x1_i;

  for (genvar k = 0; k < TreeLevels; k++) begin : gen_level
    localparam int unsigned Width = WordW >> (k + 1);
    localparam int unsigned RandLsb = 2 * (WordW - (WordW >> k));
    logic [Width-1:0] a0, a1, b0, b1, q0, q1;

    // each level takes the bits right after the level before, and all fit the tree's slice
    if (RandLsb + 2 * Width > RandTreeW) begin : gen_rand_fit
      $error("zero test level %0d runs past the randomness slice", k);
    end

    for (genvar i = 0; i < Width; i++) begin : gen_pair
      assign a0[i] = level0[k][2*i];
      assign a1[i] = level1[k][2*i];
      assign b0[i] = level0[k][2*i+1];
      assign b1[i] = level1[k][2*i+1];
    end

    dpk_hpc3_and #(
        .Width(Width)
    ) u_and (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .clear_i(clear_i),
        .a0_i   (a0),
        .a1_i   (a1),
        .b0_i   (b0),
        .b1_i   (b1),
        .rand_i (rand_i[RandLsb+:2*Width]),
        .q0_o   (q0),
        .q1_o   (q1)
    );

    assign level0[k+1] = WordW'(q0);
    assign level1[k+1] = WordW'(q1);
  end

  assign all0_o = level0[TreeLevels][0];
  assign all1_o = level1[TreeLevels][0];

endmodule
