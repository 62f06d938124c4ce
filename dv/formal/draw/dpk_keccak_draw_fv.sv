module dpk_keccak_draw_fv
  import dpk_pkg::*;
  import dpk_keccak_pkg::*;
(
    input logic                              clk_i,
    input logic                              en_in,
    input logic                              clear_in,
    input logic                              start_in,
    input dpk_keccak_cmd_t                   cmd_in,
    input dpk_strm_t                         abs_strm0_in,
    input dpk_strm_t                         abs_strm1_in,
    input logic                              sqz_ready_in,
    input logic            [RandKeccakW-1:0] rand_in,
    input logic                              valid_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic done, abs_ready, draw, want;
  dpk_strm_t sqz_strm0, sqz_strm1;

  dpk_keccak u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_keccak_en_i    (en_in),
      .seq_keccak_clear_i (clear_in),
      .seq_keccak_start_i (start_in),
      .seq_keccak_cmd_i   (cmd_in),
      .keccak_seq_done_o  (done),
      .abs_strm0_i        (abs_strm0_in),
      .abs_strm1_i        (abs_strm1_in),
      .keccak_abs_ready_o (abs_ready),
      .keccak_sqz_strm0_o (sqz_strm0),
      .keccak_sqz_strm1_o (sqz_strm1),
      .sqz_ready_i        (sqz_ready_in),
      .prng_keccak_rand_i (rand_in),
      .prng_keccak_valid_i(valid_in),
      .keccak_prng_draw_o (draw),
      .keccak_prng_want_o (want)
  );

  // a chi group waits for its randomness; the checker's frozen set, with the sponge control and
  // the chi gadget around it
  typedef struct packed {
    dpk_keccak_state_t      state0;
    dpk_keccak_state_t      state1;
    logic [PhaseW-1:0]      phase;
    logic [RoundW-1:0]      round;
    dpk_keccak_sponge_e     sponge;
    logic [LaneIdxW-1:0]    lane;
    logic [ByteLenW-1:0]    abs_left;
    logic [SpongeWordW-1:0] sqz_words;
    logic                   padded;
    logic                   sha3;
    logic                   rate72;
    dpk_keccak_chi_t        chi0;
    dpk_keccak_chi_t        chi1;
  } frozen_t;

  typedef struct packed {
    dpk_strm_t              sqz0;
    dpk_strm_t              sqz1;
    logic [KeccakLaneW-1:0] sqz_open;
  } result_t;

  logic restart, chi_issue, need, stall, sqz_fire;
  frozen_t frozen;
  result_t result;

  assign restart = en_in && (clear_in || start_in);
  assign chi_issue = u_dut.sponge_q == SpongePerm && u_dut.phase_q != PhaseLinear;
  assign need = en_in && !restart && chi_issue;
  assign stall = need && !valid_in;
  assign sqz_fire = sqz_strm0.valid && sqz_ready_in;

  assign frozen = '{
          state0: u_dut.state0,
          state1: u_dut.state1,
          phase: u_dut.phase_q,
          round: u_dut.round_q,
          sponge: u_dut.sponge_q,
          lane: u_dut.lane_q,
          abs_left: u_dut.abs_left_q,
          sqz_words: u_dut.sqz_words_q,
          padded: u_dut.padded_q,
          sha3: u_dut.sha3_q,
          rate72: u_dut.rate72_q,
          chi0: u_dut.chi0,
          chi1: u_dut.chi1
      };
  assign result = '{sqz0: u_dut.sqz0_q, sqz1: u_dut.sqz1_q, sqz_open: u_dut.sqz_open_q};

  logic stall_q;

  dpk_fv_draw_rules #(
      .HeldW  ($bits(frozen_t)),
      .HasWant(1'b1)
  ) u_rules (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .draw_i   (draw),
      .valid_i  (valid_in),
      .allowed_i(en_in && !restart),
      .need_i   (need),
      .stall_i  (stall),
      .held_i   (frozen),
      .want_i   (want),
      .stall_q_o(stall_q)
  );

  // previous cycle
  logic sqz_fire_q, command_q;
  logic [1:0] mode, mode_q;
  result_t result_q;

  assign mode = {u_dut.sha3_q, u_dut.rate72_q};

  always @(posedge clk_i) begin
    sqz_fire_q <= sqz_fire;
    command_q  <= rst_ni && !restart;
    mode_q     <= mode;
    result_q   <= result;
  end

  always @(*) begin
    if (rst_ni) begin
      // nothing is absorbed while a chi group waits
      if (stall) assert (!abs_ready);

      // the wait holds the permutation, and no squeeze word or done follows from it; a word
      // already offered may still leave
      if (stall_q) begin
        assert (!u_dut.done_q);
        assert (result == result_q || (sqz_fire_q && result == '0));
      end

      // suffix and rate change only with a start or a clear
      if (command_q) assert (mode == mode_q);
    end
  end

  // a chi group waits for an offer and draws it when it comes
  always @(*) begin
    if (rst_ni) begin
      cover (stall);
      cover (stall_q && need && valid_in);
      cover (stall && u_dut.rate72_q);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{done, sqz_strm1};

endmodule
