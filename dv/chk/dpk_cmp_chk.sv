// the checker takes whole ports and internal registers and reads only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
module dpk_cmp_chk
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        seq_cmp_en_i,
    input logic                                        seq_cmp_clear_i,
    input logic                                        seq_cmp_start_i,
    input dpk_cmp_cmd_t                                seq_cmp_cmd_i,
    input logic                                        cmp_seq_done_o,
    input dpk_strm_t                                   acc_cmp_strm0_i,
    input dpk_strm_t                                   acc_cmp_strm1_i,
    input logic                                        cmp_acc_ready_o,
    input dpk_strm_t                                   ct_cmp_strm_i,
    input logic                                        cmp_ct_ready_o,
    input dpk_strm_t                                   scratch_cmp_strm0_i,
    input dpk_strm_t                                   scratch_cmp_strm1_i,
    input logic                                        cmp_scratch_ready_o,
    input dpk_strm_t                                   cmp_scratch_strm0_o,
    input dpk_strm_t                                   cmp_scratch_strm1_o,
    input logic                                        scratch_cmp_ready_i,
    input logic           [       CtxW-1:0]            host_cmp_ctx_i,
    input logic                                        key_valid_o,
    input logic                                        key_ready_i,
    input logic           [       KeyW-1:0]            key_data_o,
    input logic           [       CtxW-1:0]            key_ctx_o,
    input logic                                        key_share_o,
    input logic                                        prng_cmp_valid_i,
    input logic                                        cmp_prng_draw_o,
    input dpk_cmp_state_e                              state_q,
    input logic           [    KeyIdxW-1:0]            word_q,
    input logic                                        run,
    input logic                                        clear,
    input logic                                        word_take,
    input logic                                        acc_en,
    input logic                                        scratch_take,
    input logic           [      WordW-1:0]            x0_q,
    input logic           [      WordW-1:0]            x1_q,
    input logic           [DrainCycles-1:0]            vld_q,
    input logic                                        eq0,
    input logic                                        eq1,
    input logic                                        acc0,
    input logic                                        acc1,
    input logic           [   KeyWords-1:0][WordW-1:0] hold0_q,
    input logic           [   KeyWords-1:0][WordW-1:0] hold1_q,
    input logic           [      WordW-1:0]            diff0_q,
    input logic           [      WordW-1:0]            diff1_q,
    input logic           [      WordW-1:0]            sel0,
    input logic           [      WordW-1:0]            sel1,
    input logic           [      WordW-1:0]            out0_q,
    input logic           [      WordW-1:0]            out1_q,
    input logic                                        out_valid_q,
    input logic           [       KeyW-1:0]            key1_q,
    input logic                                        key_valid_q,
    input logic                                        show0_q,
    input logic                                        load1_q
);

  logic masked;
  logic [WordW-1:0] fold0, fold1;

  assign masked = (state_q == StInit) || (state_q == StWords) || (state_q == StDrain)
      || (state_q == StSelMul);

  // every secret register of the unit, folded per share domain
  always_comb begin
    fold0 = x0_q | diff0_q | sel0 | out0_q | WordW'(eq0) | WordW'(acc0);
    fold1 = x1_q | diff1_q | sel1 | out1_q | WordW'(eq1) | WordW'(acc1);
    for (int w = 0; w < int'(KeyWords); w++) begin
      fold0 |= hold0_q[w];
      fold1 |= hold1_q[w] | key1_q[WordW*w+:WordW];
    end
  end

  // the randomness slices of one draw never overlap and fit the field
  if (RandTreeLsb + RandTreeW > RandAccLsb || RandAccLsb + RandAccW > RandSelLsb
      || RandUsedW > RandSampW) begin : gen_rand_slices
    $error("cmp: randomness slices overlap or exceed the field");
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

  // randomness
  draw_needs_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_prng_draw_o |-> prng_cmp_valid_i);

  draw_only_masked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_prng_draw_o |-> masked && run);

  // a masked step draws any offer, a word step once both streams offer a word
  draw_issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run && !seq_cmp_start_i && prng_cmp_valid_i && masked
      && (state_q != StWords || acc_cmp_strm0_i.valid && ct_cmp_strm_i.valid) |-> cmp_prng_draw_o);

  rand_stall_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run && !seq_cmp_start_i && !prng_cmp_valid_i && masked |=> reset_seen_q || $stable(
      {state_q, word_q, vld_q, hold0_q, hold1_q}
  ) && !cmp_seq_done_o);

  // no gadget register moves without a draw
  gadgets_need_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cmp_prng_draw_o && !(seq_cmp_en_i && seq_cmp_clear_i) |=> reset_seen_q || $stable(
      {x0_q, x1_q, eq0, eq1, acc0, acc1, sel0, sel1}
  ));

  // compared words: both streams together, shares in lockstep, same strobes and last
  acc_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_cmp_strm0_i.valid == acc_cmp_strm1_i.valid);

  readies_together_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_acc_ready_o == cmp_ct_ready_o);

  take_needs_both_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_acc_ready_o |-> acc_cmp_strm0_i.valid && ct_cmp_strm_i.valid && state_q == StWords
          && cmp_prng_draw_o);

  take_fields_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_take |-> acc_cmp_strm0_i.last == ct_cmp_strm_i.last
          && acc_cmp_strm0_i.strb == ct_cmp_strm_i.strb);

  acc_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_cmp_strm0_i.valid && !cmp_acc_ready_o && !clear |=> reset_seen_q || acc_cmp_strm0_i.valid && $stable(
      acc_cmp_strm0_i
  ) && $stable(
      acc_cmp_strm1_i
  ));

  ct_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ct_cmp_strm_i.valid && !cmp_ct_ready_o && !clear |=> reset_seen_q || ct_cmp_strm_i.valid && $stable(
      ct_cmp_strm_i
  ));

  // the accumulator takes exactly the words that went into the tree
  acc_takes_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_en |-> state_q == StInit || vld_q[DrainCycles-1]);

  // key words from the scratch
  scratch_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scratch_cmp_strm0_i.valid == scratch_cmp_strm1_i.valid);

  scratch_ready_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_scratch_ready_o |-> run && (state_q == StSelKeep || state_q == StSelTake
          || state_q == StKeyIn));

  scratch_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scratch_cmp_strm0_i.valid && !cmp_scratch_ready_o && !clear |=> reset_seen_q || scratch_cmp_strm0_i.valid && $stable(
      scratch_cmp_strm0_i
  ) && $stable(
      scratch_cmp_strm1_i
  ));

  // selected words: lockstep, held under backpressure, zero while not valid
  out_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_scratch_strm0_o.valid == cmp_scratch_strm1_o.valid
          && cmp_scratch_strm0_o.last == cmp_scratch_strm1_o.last
          && cmp_scratch_strm0_o.strb == cmp_scratch_strm1_o.strb);

  out_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_scratch_strm0_o.valid && !scratch_cmp_ready_i |=> reset_seen_q || !run || ($stable(
      cmp_scratch_strm0_o
  ) && $stable(
      cmp_scratch_strm1_o
  )));

  out_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cmp_scratch_strm0_o.valid |-> cmp_scratch_strm0_o == '0 && cmp_scratch_strm1_o == '0);

  out_last_on_word_3_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_scratch_strm0_o.valid |-> cmp_scratch_strm0_o.last == (word_q == KeyIdxW'(KeyWords - 1))
          && cmp_scratch_strm0_o.strb == '1);

  // key port: zero while not valid, held until taken, share 0 first, a zero cycle between shares
  key_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !key_valid_o |-> key_data_o == '0 && key_ctx_o == '0 && !key_share_o);

  key_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o && !key_ready_i |=> reset_seen_q || !run || (key_valid_o && $stable(
      {key_data_o, key_ctx_o, key_share_o}
  )));

  key_gap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o && !key_share_o |=> reset_seen_q || !(key_valid_o && key_share_o));

  key_gap_register_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StKeyGap |-> key1_q == '0 && !show0_q && hold0_q == '0 && !key_valid_q);

  key_ctx_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o |-> key_ctx_o == host_cmp_ctx_i);

  // the bus merge never has both shares at its inputs
  key_merge_one_share_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key1_q != '0 |-> hold0_q == '0);

  // share 1 leaves only after share 0 of the same command was taken
  logic share0_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) share0_taken_q <= 1'b0;
    else if (seq_cmp_en_i && (seq_cmp_clear_i || seq_cmp_start_i)) share0_taken_q <= 1'b0;
    else if (key_valid_o && key_ready_i && !key_share_o) share0_taken_q <= 1'b1;
  end

  key_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o && key_share_o |-> share0_taken_q);

  // the port is low throughout reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      key_low_in_reset_a :
      assert (!key_valid_o && key_data_o == '0 && key_ctx_o == '0 && !key_share_o)
      else $error("cmp: key port not low in reset");
    end
  end

  // nothing moves while disabled, and nothing is offered
  disabled_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_cmp_en_i |-> !cmp_acc_ready_o && !cmp_ct_ready_o && !cmp_scratch_ready_o
          && !cmp_scratch_strm0_o.valid && !key_valid_o && !cmp_prng_draw_o && !cmp_seq_done_o);

  disabled_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_cmp_en_i |=> reset_seen_q || $stable(
      {state_q, word_q, vld_q, fold0, fold1, show0_q, load1_q, out_valid_q, key_valid_q}
  ));

  // a clear zeroizes every secret register and drops the port
  zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_cmp_en_i && seq_cmp_clear_i |=> reset_seen_q || fold0 == '0 && fold1 == '0 && state_q == StIdle
          && !key_valid_q && !out_valid_q && vld_q == '0);

  clear_drops_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_cmp_en_i && seq_cmp_clear_i |-> !key_valid_o && key_data_o == '0
          && !cmp_scratch_strm0_o.valid);

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_cmp_en_i && seq_cmp_start_i && !seq_cmp_clear_i |-> state_q == StIdle
          || state_q == StDone);

  /* verilator lint_on SYNCASYNCNET */

  // moving cycles from start to done depend on the command and the word count only: a cycle
  // counts unless the unit is disabled or waits for randomness, a stream or the consumer
  logic wait_cycle, done_q;
  int unsigned moves, words;
  int unsigned seen_moves[logic [31:0]];
  logic [31:0] count_key;
  dpk_cmp_mode_e mode_q;

  always_comb begin
    wait_cycle = !run;
    unique case (state_q)
      StInit, StDrain, StSelMul: wait_cycle |= !prng_cmp_valid_i;
      StWords: wait_cycle |= !word_take;
      StSelKeep, StSelTake, StKeyIn: wait_cycle |= !scratch_take;
      StSelOut: wait_cycle |= !scratch_cmp_ready_i;
      StKeyOut0, StKeyOut1: wait_cycle |= !key_ready_i;
      StIdle, StDone: wait_cycle = 1'b1;
      default: ;
    endcase
  end

  assign count_key = {mode_q, 30'(words)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moves  <= 0;
      words  <= 0;
      mode_q <= CmpInit;
    end else if (seq_cmp_en_i && (seq_cmp_clear_i || seq_cmp_start_i)) begin
      moves  <= 0;
      words  <= 0;
      mode_q <= seq_cmp_cmd_i.mode;
    end else begin
      if (!wait_cycle) moves <= moves + 1;
      if (word_take) words <= words + 1;
      if (cmp_seq_done_o && !done_q) begin
        if (seen_moves.exists(count_key)) begin
          constant_count_a :
          assert (seen_moves[count_key] == moves)
          else
            $error(
                "cmp: %0d moving cycles in mode %0d over %0d words, %0d before",
                moves,
                mode_q,
                words,
                seen_moves[count_key]
            );
        end else begin
          seen_moves[count_key] = moves;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_q <= 1'b0;
    else done_q <= cmp_seq_done_o;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dpk_cmp dpk_cmp_chk u_cmp_chk (.*);

// key port rules of the formal proof, as concurrent properties
module dpk_cmp_key_chk
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     seq_cmp_en_i,
    input logic                                     seq_cmp_clear_i,
    input logic                                     seq_cmp_start_i,
    input dpk_cmp_cmd_t                             seq_cmp_cmd_i,
    input logic                                     cmp_seq_done_o,
    input logic                                     cmp_scratch_ready_o,
    input dpk_strm_t                                scratch_cmp_strm0_i,
    input dpk_strm_t                                scratch_cmp_strm1_i,
    input logic                                     key_valid_o,
    input logic                                     key_ready_i,
    input logic           [    KeyW-1:0]            key_data_o,
    input logic           [    CtxW-1:0]            key_ctx_o,
    input logic                                     key_share_o,
    input logic           [    CtxW-1:0]            host_cmp_ctx_i,
    input dpk_cmp_state_e                           state_q,
    input logic           [ KeyIdxW-1:0]            word_q,
    input logic           [KeyWords-1:0][WordW-1:0] hold0_q,
    input logic           [KeyWords-1:0][WordW-1:0] hold1_q,
    input logic           [    KeyW-1:0]            key1_q,
    input logic           [    CtxW-1:0]            key_ctx_q,
    input logic                                     key_valid_q,
    input logic                                     key_share_q,
    input logic                                     show0_q,
    input logic                                     load1_q
);

  logic clear, start, give, stop, key_mode_q, owed1_q, gave0_q, gave1_q, withdrawn_q;
  logic key_open_q, stopped_q;
  logic [KeyIdxW-1:0] taken_q;
  logic [KeyWords-1:0][WordW-1:0] share0_q, share1_q;
  logic [CtxW-1:0] ctx_q;

  assign clear = seq_cmp_en_i && seq_cmp_clear_i;
  assign start = seq_cmp_en_i && !seq_cmp_clear_i && seq_cmp_start_i;
  assign give  = key_valid_o && key_ready_i;
  assign stop  = key_open_q && !seq_cmp_en_i;

  // key words as taken, and the beats given since the command started
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_mode_q <= 1'b0;
      taken_q <= '0;
      share0_q <= '0;
      share1_q <= '0;
      ctx_q <= '0;
      owed1_q <= 1'b0;
      gave0_q <= 1'b0;
      gave1_q <= 1'b0;
      withdrawn_q <= 1'b0;
      key_open_q <= 1'b0;
      stopped_q <= 1'b0;
    end else if (clear) begin
      key_mode_q <= 1'b0;
      owed1_q <= 1'b0;
      withdrawn_q <= 1'b1;
      key_open_q <= 1'b0;
      stopped_q <= 1'b0;
    end else if (start) begin
      key_mode_q <= (seq_cmp_cmd_i.mode == CmpKeyOut);
      taken_q <= '0;
      ctx_q <= host_cmp_ctx_i;
      owed1_q <= 1'b0;
      gave0_q <= 1'b0;
      gave1_q <= 1'b0;
      withdrawn_q <= 1'b0;
      key_open_q <= (seq_cmp_cmd_i.mode == CmpKeyOut);
    end else begin
      if (cmp_seq_done_o) key_open_q <= 1'b0;
      if (stop) begin
        withdrawn_q <= 1'b1;
        stopped_q   <= 1'b1;
      end
      if (key_mode_q && cmp_scratch_ready_o && scratch_cmp_strm0_i.valid) begin
        share0_q[taken_q] <= scratch_cmp_strm0_i.data;
        share1_q[taken_q] <= scratch_cmp_strm1_i.data;
        taken_q <= taken_q + 1'b1;
      end
      if (give) begin
        owed1_q <= !key_share_o;
        gave0_q <= gave0_q || !key_share_o;
        gave1_q <= gave1_q || key_share_o;
      end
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

  key_share1_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o |-> key_share_o == owed1_q && key_mode_q && key_ctx_o == ctx_q);

  key_gap_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      give && !key_share_o |=> reset_seen_q || !key_valid_o && key_data_o == '0);

  key_share0_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o && !key_share_o |-> key_data_o == share0_q);

  key_share1_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o && key_share_o |-> key_data_o == share1_q);

  key_held_unless_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o && !key_ready_i ##1 seq_cmp_en_i && !seq_cmp_clear_i |->
      reset_seen_q || key_valid_o && $stable(
      key_data_o
  ) && $stable(
      key_ctx_o
  ) && $stable(
      key_share_o
  ));

  key_clear_withdraws_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear |-> !key_valid_o && key_data_o == '0);

  // a beat withdrawn by the enable's fall or a clear leaves the port zero in that cycle
  key_withdrawn_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o && !key_ready_i ##1 (!seq_cmp_en_i || seq_cmp_clear_i) |->
      reset_seen_q || !key_valid_o && key_data_o == '0 && key_ctx_o == '0 && !key_share_o);

  // the enable returns to a stopped key command only with the clear, as the sequencer gives it
  key_reenable_clears_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stopped_q && seq_cmp_en_i |-> seq_cmp_clear_i);

  key_none_after_withdrawal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) withdrawn_q |-> !key_valid_o);

  key_done_after_both_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_seq_done_o && key_mode_q |-> gave0_q && gave1_q);

  /* verilator lint_on SYNCASYNCNET */

  // previous offer
  logic gap_q, offer_q, held_ok, key_state;
  logic [KeyW-1:0] data_q;
  logic [CtxW-1:0] key_ctx_prev_q;
  logic share_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= 1'b0;
      offer_q <= 1'b0;
      data_q <= '0;
      key_ctx_prev_q <= '0;
      share_q <= 1'b0;
    end else begin
      gap_q <= give && !key_share_o;
      offer_q <= key_valid_o && !key_ready_i;
      data_q <= key_data_o;
      key_ctx_prev_q <= key_ctx_o;
      share_q <= key_share_o;
    end
  end

  always_comb begin
    held_ok = 1'b1;
    for (int w = 0; w < int'(KeyWords); w++) begin
      if (state_q == StKeyOut0 || KeyIdxW'(w) < taken_q) begin
        if (hold0_q[w] != share0_q[w] || hold1_q[w] != share1_q[w]) held_ok = 1'b0;
      end
    end
  end

  assign key_state = state_q inside {StKeyIn, StKeyOut0, StKeyGap, StKeyOut1};

  /* verilator lint_off SYNCASYNCNET */

  key_offer_between_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_valid_o |-> taken_q == '0 && !start);

  key_offer_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offer_q && seq_cmp_en_i && !seq_cmp_clear_i |-> key_valid_o && key_data_o == data_q && key_ctx_o == key_ctx_prev_q
      && key_share_o == share_q);

  key_ctx_fixed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q inside {StIdle, StDone}) |-> host_cmp_ctx_i == ctx_q);

  key_state_in_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StKeyIn |-> key_mode_q && word_q == taken_q && held_ok && !gave0_q && !gave1_q
      && !owed1_q);

  key_state_out0_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StKeyOut0 |-> held_ok && !gave0_q && !gave1_q && !owed1_q && show0_q
      && key_valid_q && !key_share_q && !load1_q && key1_q == '0 && key_ctx_q == ctx_q
      && key_mode_q && taken_q == '0);

  key_state_gap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StKeyGap |-> load1_q && !key_valid_q && key1_q == '0 && hold1_q == share1_q
      && hold0_q == '0 && !show0_q && (gap_q || stopped_q) && owed1_q && gave0_q && !gave1_q && key_mode_q
      && taken_q == '0);

  key_state_out1_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StKeyOut1 |-> !load1_q && key_valid_q && key_share_q && !show0_q
      && key1_q == share1_q && hold1_q == '0 && hold0_q == '0 && key_ctx_q == ctx_q && owed1_q
      && gave0_q && !gave1_q && key_mode_q && taken_q == '0);

  key_state_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDone && key_mode_q |-> gave0_q && gave1_q);

  key_registers_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q inside {StKeyOut0, StKeyOut1} || !key_valid_q && key1_q == '0 && !show0_q
       && key_ctx_q == '0 && !key_share_q) && (state_q == StKeyGap || !load1_q));

  key_mode_states_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (key_mode_q ? (key_state || state_q == StDone) : (!key_state && !owed1_q))
      && (!withdrawn_q || stopped_q || state_q == StIdle && !key_mode_q)
      && (!stopped_q || key_open_q && withdrawn_q)
      && (!key_open_q || (key_mode_q && !withdrawn_q || stopped_q) && state_q != StIdle)
      && (!key_mode_q || state_q == StDone || key_open_q)
      && (state_q == StKeyGap || state_q == StIdle || !gap_q));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_cmp dpk_cmp_key_chk u_cmp_key_chk (.*);
