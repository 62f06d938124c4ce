module dpk_prng_core
  import dpk_pkg::*;
  import dpk_prng_pkg::*;
#(
    parameter int unsigned Instance = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        ctrl_core_clear_i,
    input  logic                        ctrl_core_base_i,
    input  logic [WordsPerInstance-1:0] ctrl_core_word_en_i,
    input  logic [           WordW-1:0] capture_core_word_i,
    input  logic                        ctrl_core_step_i,
    input  logic [          PhaseW-1:0] ctrl_core_phase_i,
    output logic [       PrngRateW-1:0] core_out_rate_o
);

  state_t state_d, state_q;
  state_t round_state[RoundsPerStep+1];
  lane_t  round_const[  RoundsPerStep];
  state_t seeded;
  logic   state_en;

  // four rounds per step
  always_comb begin
    for (int r = 0; r < RoundsPerStep; r++) begin
      round_const[r] = '0;
      for (int p = 0; p < Phases; p++) begin
        if (ctrl_core_phase_i == PhaseW'(p)) round_const[r] = RoundConst[RoundsPerStep*p+r];
      end
    end
  end

  assign round_state[0] = state_q;

  for (genvar r = 0; r < RoundsPerStep; r++) begin : g_round
    dpk_prng_round u_round (
        .state_i      (round_state[r]),
        .round_const_i(round_const[r]),
        .state_o      (round_state[r+1])
    );
  end

  // seed words xor into the rate
  always_comb begin
    seeded = state_q;
    for (int w = 0; w < WordsPerInstance; w++) begin
      if (ctrl_core_word_en_i[w]) begin
        seeded[w*LanesPerWord+:LanesPerWord] = state_q[w*LanesPerWord+:LanesPerWord] ^
            capture_core_word_i;
      end
    end
  end

  always_comb begin
    state_d = seeded;
    if (ctrl_core_clear_i) begin
      state_d = '0;
    end else if (ctrl_core_base_i) begin
      state_d = '0;
      state_d[TagLane] = instance_tag(Instance);
    end else if (ctrl_core_step_i) begin
      state_d = round_state[RoundsPerStep];
    end
  end

  assign state_en = ctrl_core_clear_i || ctrl_core_base_i || ctrl_core_step_i ||
      |ctrl_core_word_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= '0;
    else if (state_en) state_q <= state_d;
  end

  assign core_out_rate_o = state_q[RateLanes-1:0];

endmodule
