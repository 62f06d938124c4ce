module dpk_keccak_chi
  import dpk_pkg::*;
  import dpk_keccak_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                en_i,
    input  logic                                clear_i,
    input  logic              [     GroupW-1:0] group_i,
    input  dpk_keccak_state_t                   state0_i,
    input  dpk_keccak_state_t                   state1_i,
    input  logic              [RandKeccakW-1:0] rand_i,
    output dpk_keccak_chi_t                     chi0_o,
    output dpk_keccak_chi_t                     chi1_o
);

  logic [Lanes-1:0][ChiSlices-1:0] slices0, slices1;
  dpk_keccak_chi_t not_next0, next1, after0, after1;

  // slice group select, sharewise
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      slices0[lane] = state0_i[lane*KeccakLaneW+group_i*ChiSlices+:ChiSlices];
      slices1[lane] = state1_i[lane*KeccakLaneW+group_i*ChiSlices+:ChiSlices];
    end
  end

  // operands of (not a[x+1]) and a[x+2]; the inversion stays on share 0
  always_comb begin
    for (int slice = 0; slice < ChiSlices; slice++) begin
      for (int y = 0; y < 5; y++) begin
        for (int x = 0; x < 5; x++) begin
          not_next0[slice*Lanes+x+5*y] = ~slices0[(x+1)%5+5*y][slice];
          next1[slice*Lanes+x+5*y] = slices1[(x+1)%5+5*y][slice];
          after0[slice*Lanes+x+5*y] = slices0[(x+2)%5+5*y][slice];
          after1[slice*Lanes+x+5*y] = slices1[(x+2)%5+5*y][slice];
        end
      end
    end
  end

  dpk_hpc3_and #(
      .Width(ChiW)
  ) u_and (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .clear_i(clear_i),
      .a0_i   (not_next0),
      .a1_i   (next1),
      .b0_i   (after0),
      .b1_i   (after1),
      .rand_i (rand_i),
      .q0_o   (chi0_o),
      .q1_o   (chi1_o)
  );

endmodule
