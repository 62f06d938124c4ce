module dpk_prng_round
  import dpk_prng_pkg::*;
(
    input  state_t state_i,
    input  lane_t  round_const_i,
    output state_t state_o
);

  lane_t column[5];
  lane_t column_fold[5];
  state_t theta;
  state_t rho_pi;

  // theta
  always_comb begin
    for (int x = 0; x < 5; x++) begin
      column[x] = state_i[x] ^ state_i[x+5] ^ state_i[x+10] ^ state_i[x+15] ^ state_i[x+20];
    end
    for (int x = 0; x < 5; x++) begin
      column_fold[x] = column[(x+4)%5] ^ rotl(column[(x+1)%5], 1);
    end
    for (int i = 0; i < KeccakLanes; i++) begin
      theta[i] = state_i[i] ^ column_fold[i%5];
    end
  end

  // rho and pi
  always_comb begin
    for (int x = 0; x < 5; x++) begin
      for (int y = 0; y < 5; y++) begin
        rho_pi[y+5*((2*x+3*y)%5)] = rotl(theta[x+5*y], RhoOffset[x+5*y]);
      end
    end
  end

  // chi and iota
  always_comb begin
    for (int x = 0; x < 5; x++) begin
      for (int y = 0; y < 5; y++) begin
        state_o[x+5*y] = rho_pi[x+5*y] ^ (~rho_pi[(x+1)%5+5*y] & rho_pi[(x+2)%5+5*y]);
      end
    end
    state_o[0] = state_o[0] ^ round_const_i;
  end

endmodule
