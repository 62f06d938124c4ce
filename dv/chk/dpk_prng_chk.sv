module dpk_prng_chk
  import dpk_pkg::*;
  import dpk_prng_pkg::*;
#(
    parameter int unsigned SampConsumers = 4
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        seq_prng_en_i,
    input logic                                        seq_prng_clear_i,
    input logic                                        entropy_valid_i,
    input logic          [                  WordW-1:0] entropy_data_i,
    input logic                                        entropy_ready_o,
    input logic                                        seq_prng_reseed_i,
    input logic                                        prng_seq_ready_o,
    input logic                                        prng_seq_err_o,
    input logic                                        seq_prng_boundary_i,
    input logic                                        mul_prng_boundary_i,
    input logic          [            RandKeccakW-1:0] prng_keccak_rand_o,
    input logic                                        prng_keccak_valid_o,
    input logic                                        keccak_prng_draw_i,
    input logic                                        keccak_prng_want_i,
    input logic          [              RandSampW-1:0] prng_samp_rand_o,
    input logic                                        prng_samp_valid_o,
    input logic                                        samp_prng_draw_i,
    input logic          [               RandMulW-1:0] prng_mul_rand_o,
    input logic                                        prng_mul_valid_o,
    input logic                                        mul_prng_draw_i,
    input logic                                        mul_prng_want_i,
    input logic          [              RandSampW-1:0] prng_rm_rand_o,
    input logic                                        prng_rm_valid_o,
    input logic                                        rm_prng_draw_i,
    input logic          [                 RmWinW-1:0] rm_win_q,
    input logic                                        seq_prng_draw_start_i,
    input dpk_draw_cmd_t                               seq_prng_draw_cmd_i,
    input dpk_strm_t                                   prng_draw_strm0_o,
    input dpk_strm_t                                   prng_draw_strm1_o,
    input logic                                        draw_prng_ready_i,
    input logic          [          SampConsumers-1:0] route_samp_select_i,
    input prng_mode_e                                  mode_q,
    input logic                                        due_q,
    input logic                                        pending_q,
    input logic                                        seed_start,
    input logic          [                  WordW-1:0] capture_q,
    input logic                                        capture_full_q,
    input prng_flop_en_t                               flop_en,
    input logic                                        draw_fill,
    input logic                                        draw_idle,
    input logic                                        draw_share0_word,
    input logic                                        draw_share1_word,
    input logic          [PrngInstances*PrngRateW-1:0] core_rate
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  logic clear, live, any_draw, any_want, held_end, quiet, stream_live;

  assign clear = seq_prng_en_i && seq_prng_clear_i;
  assign live = seq_prng_en_i && !seq_prng_clear_i && !prng_seq_err_o;
  assign any_draw = keccak_prng_draw_i || samp_prng_draw_i || mul_prng_draw_i;
  assign any_want = keccak_prng_want_i || mul_prng_want_i;
  assign held_end = prng_seq_ready_o && (rm_win_q != '0) && any_want;

  // a clear, a health failure or a dropped enable cuts a draw beat short on purpose
  assign stream_live = rst_ni && seq_prng_en_i && !seq_prng_clear_i && !prng_seq_err_o;

  // nothing that can move the unit
  assign quiet = seq_prng_en_i && !seq_prng_clear_i && !any_draw && !rm_prng_draw_i &&
      !held_end && !seq_prng_reseed_i &&
      !(due_q && (seq_prng_boundary_i || mul_prng_boundary_i)) && !pending_q &&
      ((mode_q == PrngIdle) || (mode_q == PrngRun) || prng_seq_err_o) && !capture_full_q &&
      !(entropy_valid_i && entropy_ready_o) && draw_idle && !seq_prng_draw_start_i;

  // entropy port
  dpk_handshake_chk #(
      .Width(WordW)
  ) u_entropy_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(entropy_valid_i),
      .ready_i(entropy_ready_o),
      .data_i (entropy_data_i)
  );

  no_ready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !entropy_ready_o);

  ready_only_to_collect_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entropy_ready_o |-> (mode_q == PrngSeed || draw_fill) && !prng_seq_err_o && seq_prng_en_i);

  // a word held while the unit is disabled is cleared on the next enabled cycle
  capture_clears_between_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture_full_q && seq_prng_en_i |=> reset_seen_q || !capture_full_q && (capture_q == '0));

  capture_zero_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !capture_full_q |-> capture_q == '0);

  // consumers
  keccak_draw_when_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keccak_prng_draw_i |-> prng_keccak_valid_o);

  samp_draw_when_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) samp_prng_draw_i |-> prng_samp_valid_o);

  mul_draw_when_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_prng_draw_i |-> prng_mul_valid_o);

  keccak_draw_wanted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keccak_prng_draw_i |-> keccak_prng_want_i);

  mul_draw_wanted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_prng_draw_i |-> mul_prng_want_i);

  samp_one_consumer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(route_samp_select_i));

  valids_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prng_keccak_valid_o == prng_mul_valid_o) && (prng_samp_valid_o == prng_seq_ready_o) &&
      (prng_rm_valid_o == prng_seq_ready_o) &&
      (prng_mul_valid_o == (prng_seq_ready_o && (rm_win_q == '0))));

  // the decoder's three windows of a step, each taken once and by no other consumer: the third,
  // from the sampling field, ends the step, and the first two leave the sampling field whole
  rm_draw_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_prng_draw_i |-> !any_draw);

  rm_draw_when_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_prng_draw_i |-> prng_rm_valid_o);

  rm_window_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_win_q < RmWinW'(RmWindows));

  rm_window_holds_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_prng_draw_i && (rm_win_q < RmWinW'(RmWindows - 1)) && !held_end && !clear |=>
      reset_seen_q || (rm_win_q == $past(rm_win_q) + 1'b1) && $stable(core_rate));

  rm_last_window_steps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_prng_draw_i && (rm_win_q == RmWinW'(RmWindows - 1)) && !clear |=>
      reset_seen_q || (rm_win_q == '0) && !$stable(core_rate));

  // a step the decoder has taken part of ends only by a draw or a keccak or mul want
  rm_window_waits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rm_win_q != '0) && !rm_prng_draw_i && !any_draw && !any_want && !clear &&
      !seq_prng_reseed_i && !pending_q && !(due_q && (seq_prng_boundary_i || mul_prng_boundary_i))
      |=> reset_seen_q || $stable(rm_win_q) && $stable(core_rate));

  // a want ends the held step at once, and the decoder's windows of it are never offered
  held_step_ends_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_end && !clear |=> reset_seen_q || (rm_win_q == '0) && !$stable(core_rate));

  // progress bound: a keccak or mul want is offered its field in the same or the next cycle
  want_served_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prng_seq_ready_o && any_want && !seed_start && !prng_keccak_valid_o |=>
      reset_seen_q || !live || prng_keccak_valid_o && prng_mul_valid_o);

  window_withholds_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rm_win_q != '0) |-> !prng_keccak_valid_o && (prng_keccak_rand_o == '0) &&
      (prng_mul_rand_o == '0));

  fields_zero_when_invalid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !prng_keccak_valid_o |-> (prng_keccak_rand_o == '0) && (prng_mul_rand_o == '0));

  samp_zero_when_invalid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !prng_samp_valid_o |-> (prng_samp_rand_o == '0));

  rm_field_zero_when_invalid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !prng_rm_valid_o |-> (prng_rm_rand_o == '0));

  // idle and step rules
  idle_no_enable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet |-> (flop_en == '0));

  idle_state_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet |=> reset_seen_q || $stable(core_rate));

  no_step_while_seeding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mode_q == PrngSeed) |-> !prng_keccak_valid_o && !prng_seq_ready_o);

  seeding_changes_by_words_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mode_q == PrngSeed) && !capture_full_q && !seq_prng_reseed_i && !clear |=>
      reset_seen_q || $stable(
      core_rate
  ));

  step_refreshes_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prng_samp_valid_o && any_draw |=> reset_seen_q || !prng_samp_valid_o || !$stable(
      core_rate
  ));

  // health and zeroize
  err_sticky_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prng_seq_err_o && !clear |=> reset_seen_q || prng_seq_err_o);

  err_supplies_nothing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prng_seq_err_o |-> !prng_keccak_valid_o && !entropy_ready_o && !prng_draw_strm0_o.valid);

  clear_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear |=> reset_seen_q || (mode_q == PrngIdle) && (core_rate == '0) && (capture_q == '0) && !prng_seq_err_o &&
      !due_q && draw_idle);

  // the word before a share-1 word of a secret is never a share-0 word of it
  logic word_used, share0_last_q;

  assign word_used = seq_prng_en_i && !clear && capture_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) share0_last_q <= 1'b0;
    else if (clear) share0_last_q <= 1'b0;
    else if (word_used) share0_last_q <= draw_share0_word;
  end

  secret_shares_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_used && draw_share1_word |-> !share0_last_q);

  share_words_are_draw_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      draw_share0_word || draw_share1_word |-> word_used && draw_fill);

  // entropy draw stream
  draw_start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_prng_draw_start_i |-> draw_idle);

  draw_cmd_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_prng_draw_start_i |-> !$isunknown(
      seq_prng_draw_cmd_i
  ));

  draw_words_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_prng_draw_start_i |-> (seq_prng_draw_cmd_i.words >= 3'd1) &&
      (seq_prng_draw_cmd_i.words <= 3'd4));

  draw_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prng_draw_strm0_o.valid == prng_draw_strm1_o.valid) &&
      (prng_draw_strm0_o.last == prng_draw_strm1_o.last));

  draw_zero_when_invalid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !prng_draw_strm0_o.valid |-> (prng_draw_strm0_o == '0) && (prng_draw_strm1_o == '0));

  dpk_handshake_chk #(
      .Width($bits(dpk_strm_t))
  ) u_draw0_chk (
      .clk_i  (clk_i),
      .rst_ni (stream_live),
      .valid_i(prng_draw_strm0_o.valid),
      .ready_i(draw_prng_ready_i),
      .data_i (prng_draw_strm0_o)
  );

  dpk_handshake_chk #(
      .Width($bits(dpk_strm_t))
  ) u_draw1_chk (
      .clk_i  (clk_i),
      .rst_ni (stream_live),
      .valid_i(prng_draw_strm1_o.valid),
      .ready_i(draw_prng_ready_i),
      .data_i (prng_draw_strm1_o)
  );

  /* verilator lint_on SYNCASYNCNET */

endmodule

// field use of the formal proof, as concurrent properties
module dpk_prng_field_chk
  import dpk_pkg::*;
  import dpk_prng_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [RandKeccakW-1:0] prng_keccak_rand_o,
    input logic                   prng_keccak_valid_o,
    input logic                   keccak_prng_draw_i,
    input logic                   keccak_prng_want_i,
    input logic [  RandSampW-1:0] prng_samp_rand_o,
    input logic                   prng_samp_valid_o,
    input logic                   samp_prng_draw_i,
    input logic [   RandMulW-1:0] prng_mul_rand_o,
    input logic                   prng_mul_valid_o,
    input logic                   mul_prng_draw_i,
    input logic                   mul_prng_want_i,
    input logic [  RandSampW-1:0] prng_rm_rand_o,
    input logic                   prng_rm_valid_o,
    input logic                   rm_prng_draw_i,
    input logic                   core_update,
    input logic                   step,
    input logic                   step_draw,
    input logic [  PrngStepW-1:0] core_rate,
    input logic [     RmWinW-1:0] rm_win_q,
    input logic                   mode_run
);

  localparam int unsigned KeccakHighW = RandRmW - RandRmHighW;

  logic open, valid, rm_draw, field_draw, rm_last, held_end;

  assign open = prng_keccak_valid_o;
  assign valid = prng_samp_valid_o;
  assign rm_draw = prng_rm_valid_o && rm_prng_draw_i;
  assign field_draw = (open && (keccak_prng_draw_i || mul_prng_draw_i))
      || (valid && samp_prng_draw_i);

  // each bit of a step belongs to one field at most, and the decoder's windows split the keccak
  // field with the bits from the mul field up, and the low part of the sampling field
  if (RandKeccakLsb + RandKeccakW > RandSampLsb || RandSampLsb + RandSampW > RandMulLsb
      || RandMulLsb + RandMulW > PrngStepW) begin : gen_fields_apart
    $error("prng: consumer fields overlap or exceed the step");
  end

  if (2 * RandRmW != RandKeccakW + RandRmHighW || RandRmW > RandSampW || RandMulW > RandRmHighW
      || RandMulLsb + RandRmHighW != PrngStepW) begin : gen_rm_windows
    $error("prng: the decoder's windows do not split the step as laid out");
  end

  // decoder windows taken in the current step, and the bits its second window is owed
  logic [RmWinW-1:0] win_q;
  logic [KeccakHighW-1:0] keccak_high_q;
  logic [RandMulW-1:0] mul_q;

  assign rm_last = win_q == RmWinW'(RmWindows - 1);
  assign held_end = valid && (win_q != '0) && (keccak_prng_want_i || mul_prng_want_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) win_q <= '0;
    else if (core_update) win_q <= '0;
    else if (rm_draw) win_q <= win_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keccak_high_q <= '0;
      mul_q <= '0;
    end else if (rm_draw && open) begin
      keccak_high_q <= prng_keccak_rand_o[RandKeccakW-1-:KeccakHighW];
      mul_q <= prng_mul_rand_o;
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  fields_one_offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prng_mul_valid_o == open && prng_rm_valid_o == valid && open == (valid && win_q == '0));

  fields_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (open || (prng_keccak_rand_o == '0 && prng_mul_rand_o == '0))
      && (valid || prng_samp_rand_o == '0));

  rm_field_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !prng_rm_valid_o |-> prng_rm_rand_o == '0);

  // decoder windows
  rm_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rm_draw && field_draw));

  rm_window_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_q < RmWinW'(RmWindows));

  rm_first_window_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid && win_q == '0 |-> prng_rm_rand_o == RandSampW'(prng_keccak_rand_o[RandRmW-1:0]));

  rm_second_window_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid && win_q == 2'd1 |-> prng_rm_rand_o[KeccakHighW-1:0] == keccak_high_q
      && prng_rm_rand_o[KeccakHighW+:RandMulW] == mul_q && prng_rm_rand_o[RandSampW-1:RandRmW] == '0);

  rm_third_window_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid && rm_last |-> prng_rm_rand_o == RandSampW'(prng_samp_rand_o[RandRmW-1:0]));

  draw_steps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      field_draw || (rm_draw && rm_last) || held_end |-> step);

  rm_window_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_draw && !rm_last && !held_end |-> !step);

  no_step_without_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_draw |-> field_draw || (rm_draw && rm_last) || held_end);

  offer_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid && !field_draw && !rm_draw && !held_end ##1 valid |-> reset_seen_q || $stable(
      prng_keccak_rand_o
  ) && $stable(
      prng_samp_rand_o
  ) && $stable(
      prng_mul_rand_o
  ) && $stable(
      prng_rm_rand_o
  ));

  /* verilator lint_on SYNCASYNCNET */

  // bits of the step taken by each consumer, over every bit of the step
  localparam logic [PrngStepW-1:0] KeccakBits = PrngStepW'({RandKeccakW{1'b1}}) << RandKeccakLsb;
  localparam logic [PrngStepW-1:0] SampBits = PrngStepW'({RandSampW{1'b1}}) << RandSampLsb;
  localparam logic [PrngStepW-1:0] MulBits = PrngStepW'({RandMulW{1'b1}}) << RandMulLsb;
  localparam logic [PrngStepW-1:0] Window0Bits = PrngStepW'({RandRmW{1'b1}}) << RandKeccakLsb;
  localparam logic [PrngStepW-1:0] Window1Bits =
      (PrngStepW'({KeccakHighW{1'b1}}) << (RandKeccakLsb + RandRmW))
      | (PrngStepW'({RandRmHighW{1'b1}}) << RandMulLsb);
  localparam logic [PrngStepW-1:0] Window2Bits = PrngStepW'({RandRmW{1'b1}}) << RandSampLsb;

  logic [PrngStepW-1:0] keccak_take, samp_take, mul_take, rm_take, taken_q;
  logic [RandSampW-1:0] rm_expected;

  always_comb begin
    keccak_take = (keccak_prng_draw_i && open) ? KeccakBits : '0;
    samp_take = (samp_prng_draw_i && valid) ? SampBits : '0;
    mul_take = (mul_prng_draw_i && open) ? MulBits : '0;
    unique case (win_q)
      2'd0: begin
        rm_take = Window0Bits;
        rm_expected = RandSampW'(core_rate[RandKeccakLsb+:RandRmW]);
      end
      2'd1: begin
        rm_take = Window1Bits;
        rm_expected = RandSampW'({core_rate[RandMulLsb+:RandRmHighW],
                                  core_rate[RandKeccakLsb+RandRmW+:KeccakHighW]});
      end
      default: begin
        rm_take = Window2Bits;
        rm_expected = RandSampW'(core_rate[RandSampLsb+:RandRmW]);
      end
    endcase
    if (!rm_draw) rm_take = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) taken_q <= '0;
    else if (core_update) taken_q <= '0;
    else taken_q <= taken_q | keccak_take | samp_take | mul_take | rm_take;
  end

  /* verilator lint_off SYNCASYNCNET */

  step_bit_one_taker_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((keccak_take & (samp_take | mul_take | rm_take)) | (samp_take & (mul_take | rm_take))
       | (mul_take & rm_take)) == '0);

  step_bit_taken_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((keccak_take | samp_take | mul_take | rm_take) & taken_q) == '0);

  fields_are_step_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!open || (prng_keccak_rand_o == core_rate[RandKeccakLsb+:RandKeccakW]
                 && prng_mul_rand_o == core_rate[RandMulLsb+:RandMulW]))
      && (!valid || prng_samp_rand_o == core_rate[RandSampLsb+:RandSampW]));

  rm_window_step_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prng_rm_valid_o |-> prng_rm_rand_o == rm_expected);

  rm_window_tracked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_q == rm_win_q && (rm_win_q == '0 || mode_run));

  step_bits_taken_by_windows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      taken_q == (((win_q != '0) ? Window0Bits : '0) | ((win_q == 2'd2) ? Window1Bits : '0)));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_prng dpk_prng_field_chk u_dpk_prng_field_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .prng_keccak_rand_o (prng_keccak_rand_o),
    .prng_keccak_valid_o(prng_keccak_valid_o),
    .keccak_prng_draw_i (keccak_prng_draw_i),
    .keccak_prng_want_i (keccak_prng_want_i),
    .prng_samp_rand_o   (prng_samp_rand_o),
    .prng_samp_valid_o  (prng_samp_valid_o),
    .samp_prng_draw_i   (samp_prng_draw_i),
    .prng_mul_rand_o    (prng_mul_rand_o),
    .prng_mul_valid_o   (prng_mul_valid_o),
    .mul_prng_draw_i    (mul_prng_draw_i),
    .mul_prng_want_i    (mul_prng_want_i),
    .prng_rm_rand_o     (prng_rm_rand_o),
    .prng_rm_valid_o    (prng_rm_valid_o),
    .rm_prng_draw_i     (rm_prng_draw_i),
    .core_update        (flop_en.core),
    .step               (step),
    .step_draw          (step_draw),
    .core_rate          (core_rate),
    .rm_win_q           (rm_win_q),
    .mode_run           (mode_q == dpk_prng_pkg::PrngRun)
);
