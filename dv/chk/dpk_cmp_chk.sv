// the checker takes whole ports and internal registers and reads only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
module dpk_cmp_chk
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      seq_cmp_en_i,
    input logic                                      seq_cmp_clear_i,
    input logic                                      seq_cmp_start_i,
    input dpk_cmp_cmd_t                              seq_cmp_cmd_i,
    input logic                                      cmp_seq_done_o,
    input dpk_strm_t                                 acc_cmp_strm0_i,
    input dpk_strm_t                                 acc_cmp_strm1_i,
    input logic                                      cmp_acc_ready_o,
    input dpk_strm_t                                 ct_cmp_strm_i,
    input logic                                      cmp_ct_ready_o,
    input dpk_strm_t                                 keccak_cmp_strm0_i,
    input dpk_strm_t                                 keccak_cmp_strm1_i,
    input logic                                      cmp_keccak_ready_o,
    input dpk_strm_t                                 cmp_wr_strm0_o,
    input dpk_strm_t                                 cmp_wr_strm1_o,
    input logic                                      wr_cmp_ready_i,
    input dpk_strm_t                                 scratch_cmp_strm0_i,
    input dpk_strm_t                                 scratch_cmp_strm1_i,
    input logic                                      cmp_scratch_ready_o,
    input logic                                      key_valid_o,
    input logic                                      key_ready_i,
    input logic           [     KeyW-1:0]            key_data_o,
    input logic           [RandSampW-1:0]            prng_cmp_rand_i,
    input logic                                      prng_cmp_valid_i,
    input logic                                      cmp_prng_draw_o,
    input dpk_cmp_state_e                            state_q,
    input logic           [   PhaseW-1:0]            phase_q,
    input dpk_cmp_pass_e                             pass_q,
    input logic                                      share_q,
    input logic                                      run,
    input logic                                      clear,
    input logic                                      launch,
    input logic                                      word_take,
    input logic                                      keccak_take,
    input logic                                      scratch_take,
    input logic                                      wr_take,
    input logic                                      init_a,
    input logic                                      init_b,
    input logic                                      take_a,
    input logic                                      take_b,
    input logic                                      adv_a,
    input logic                                      adv_b,
    input logic                                      res_a0,
    input logic                                      res_a1,
    input logic                                      res_b0,
    input logic                                      res_b1,
    input logic                                      diff_en,
    input logic                                      late_en,
    input logic           [    WordW-1:0]            diff_and0,
    input logic           [    WordW-1:0]            diff_and1,
    input logic           [    WordW-1:0]            both_and0,
    input logic           [    WordW-1:0]            both_and1,
    input logic           [    WordW-1:0]            mask_and0,
    input logic           [    WordW-1:0]            mask_and1,
    input logic           [    WordW-1:0]            base0_q,
    input logic           [    WordW-1:0]            base1_q,
    input logic                                      sel_write_q,
    input logic           [ KeyWords-1:0][WordW-1:0] bar0_q,
    input logic           [ KeyWords-1:0][WordW-1:0] bar1_q,
    input logic           [ KeyWords-1:0][WordW-1:0] prime0_q,
    input logic           [ KeyWords-1:0][WordW-1:0] prime1_q,
    input logic           [   LoadsW-1:0]            bar_loads_q,
    input logic           [   LoadsW-1:0]            prime_loads_q,
    input logic           [ KeyWords-1:0][WordW-1:0] out0_q,
    input logic           [ KeyWords-1:0][WordW-1:0] out1_q,
    input logic                                      show0_q,
    input logic                                      show1_q,
    input logic           [     CtxW-1:0]            key_ctx_q,
    input logic           [OutLoadsW-1:0]            out_loads_q,
    input logic                                      key_ok,
    input logic                                      cmp_seq_key_ok_o
);

  logic masked, sel_state;
  logic [KeyW-1:0] gadgets0, gadgets1;

  assign masked = (state_q == StInit) || (state_q == StWords) || (state_q == StDrain)
      || (state_q == StSelect);
  assign sel_state = (state_q == StSelect) || (state_q == StSelEnd);
  assign gadgets0 = {diff_and0, both_and0, mask_and0, base0_q};
  assign gadgets1 = {diff_and1, both_and1, mask_and1, base1_q};

  // the slices of one draw are disjoint and fit the field
  if (RandTreeLsb + RandTreeW > RandAccLsb || RandPassW > RandSampW
      || RandDiffLsb + RandDiffW > RandBothLsb || RandBothLsb + RandBothW > RandMaskLsb
      || RandMaskLsb + RandMaskW > RandKeyLsb || RandSelW > RandSampW) begin : gen_rand_slices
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

  // draws: only with valid, only in a masked step, and whenever a masked step can move
  draw_needs_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_prng_draw_o |-> prng_cmp_valid_i);

  draw_only_masked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_prng_draw_o |-> masked && run);

  draw_issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run && !seq_cmp_start_i && prng_cmp_valid_i && masked
      && (state_q != StWords || acc_cmp_strm0_i.valid && ct_cmp_strm_i.valid) |-> cmp_prng_draw_o);

  // a masked step without randomness holds every register of the step
  rand_stall_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run && !seq_cmp_start_i && !prng_cmp_valid_i && masked |=> reset_seen_q || $stable(
      {state_q, phase_q, gadgets0, gadgets1, bar0_q, bar1_q, prime0_q, prime1_q, res_a0, res_a1}
  ) && $stable(
      {res_b0, res_b1}
  ) && !cmp_seq_done_o);

  // each draw goes to exactly one consumer, whose gadgets are the only ones that work in that cycle
  logic use_a, use_b, use_sel;

  assign use_a   = init_a || adv_a;
  assign use_b   = init_b || adv_b;
  assign use_sel = diff_en || late_en;

  draw_one_consumer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {use_a, use_b, use_sel}
  ) && (cmp_prng_draw_o == (use_a || use_b || use_sel)));

  gadgets_need_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cmp_prng_draw_o && !clear |=> reset_seen_q || $stable(
      {diff_and0, diff_and1, both_and0, both_and1, mask_and0, mask_and1}
  ));

  // a pass moves only in its own steps
  pass_a_own_steps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      use_a |-> pass_q == CmpPassA && (state_q == StInit || state_q == StWords
          || state_q == StDrain));

  pass_b_own_steps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      use_b |-> pass_q == CmpPassB && (state_q == StInit || state_q == StWords
          || state_q == StDrain));

  pass_a_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !use_a && !clear |=> reset_seen_q || $stable(
      {res_a0, res_a1}
  ));

  pass_b_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !use_b && !clear |=> reset_seen_q || $stable(
      {res_b0, res_b1}
  ));

  // compared words: both streams together, shares in lockstep, the same strobes and last
  acc_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_cmp_strm0_i.valid == acc_cmp_strm1_i.valid);

  readies_together_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_acc_ready_o == cmp_ct_ready_o && cmp_acc_ready_o == (take_a || take_b)
      && !(take_a && take_b));

  take_needs_both_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_acc_ready_o |-> acc_cmp_strm0_i.valid && ct_cmp_strm_i.valid && state_q == StWords
          && cmp_prng_draw_o);

  take_fields_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_take |-> acc_cmp_strm0_i.last == ct_cmp_strm_i.last
          && acc_cmp_strm0_i.strb == ct_cmp_strm_i.strb);

  dpk_cmp_hold_chk #(
      .Width(2 * $bits(dpk_strm_t))
  ) u_acc_held (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (seq_cmp_en_i),
      .clear_i(seq_cmp_clear_i),
      .valid_i(acc_cmp_strm0_i.valid),
      .take_i (cmp_acc_ready_o),
      .word_i ({acc_cmp_strm0_i, acc_cmp_strm1_i})
  );

  dpk_cmp_hold_chk #(
      .Width($bits(dpk_strm_t))
  ) u_ct_held (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (seq_cmp_en_i),
      .clear_i(seq_cmp_clear_i),
      .valid_i(ct_cmp_strm_i.valid),
      .take_i (cmp_ct_ready_o),
      .word_i (ct_cmp_strm_i)
  );

  // squeeze words and scratch words
  keccak_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keccak_cmp_strm0_i.valid == keccak_cmp_strm1_i.valid);

  keccak_ready_in_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_keccak_ready_o == (run && (state_q == StBarIn || state_q == StPrimeIn)
          && keccak_cmp_strm0_i.valid));

  dpk_cmp_hold_chk #(
      .Width(2 * $bits(dpk_strm_t))
  ) u_keccak_held (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (seq_cmp_en_i),
      .clear_i(seq_cmp_clear_i),
      .valid_i(keccak_cmp_strm0_i.valid),
      .take_i (cmp_keccak_ready_o),
      .word_i ({keccak_cmp_strm0_i, keccak_cmp_strm1_i})
  );

  scratch_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scratch_cmp_strm0_i.valid == scratch_cmp_strm1_i.valid);

  scratch_ready_in_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_scratch_ready_o == (run && state_q == StKeyIn && scratch_cmp_strm0_i.valid));

  dpk_cmp_hold_chk #(
      .Width(2 * $bits(dpk_strm_t))
  ) u_scratch_held (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (seq_cmp_en_i),
      .clear_i(seq_cmp_clear_i),
      .valid_i(scratch_cmp_strm0_i.valid),
      .take_i (cmp_scratch_ready_o),
      .word_i ({scratch_cmp_strm0_i, scratch_cmp_strm1_i})
  );

  // K_bar and K' change only in the first load after a clear and in the select's rotation
  int unsigned bar_words, prime_words;
  logic [1:0] turns_q;
  logic bar_first, prime_first, rotate;
  logic [KeyWords-1:0][WordW-1:0] bar0_start_q, bar1_start_q, prime0_start_q, prime1_start_q;

  assign bar_first = keccak_take && state_q == StBarIn && bar_words < KeyWords;
  assign prime_first = keccak_take && state_q == StPrimeIn && prime_words < KeyWords;
  assign rotate = diff_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_words   <= 0;
      prime_words <= 0;
      turns_q     <= '0;
    end else if (clear) begin
      bar_words   <= 0;
      prime_words <= 0;
      turns_q     <= '0;
    end else begin
      if (keccak_take && state_q == StBarIn) bar_words <= bar_words + 1;
      if (keccak_take && state_q == StPrimeIn) prime_words <= prime_words + 1;
      if (rotate) turns_q <= turns_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar0_start_q   <= '0;
      bar1_start_q   <= '0;
      prime0_start_q <= '0;
      prime1_start_q <= '0;
    end else if (launch && seq_cmp_cmd_i.mode == CmpSelect) begin
      bar0_start_q   <= bar0_q;
      bar1_start_q   <= bar1_q;
      prime0_start_q <= prime0_q;
      prime1_start_q <= prime1_q;
    end
  end

  keys_change_in_first_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear && !bar_first && !prime_first && !rotate |=> reset_seen_q || $stable(
      {bar0_q, bar1_q, prime0_q, prime1_q}
  ));

  bar_load_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bar_first |=> reset_seen_q || bar0_q == {$past(
      keccak_cmp_strm0_i.data
  ), $past(
      bar0_q[KeyWords-1:1]
  )} && bar1_q == {$past(
      keccak_cmp_strm1_i.data
  ), $past(
      bar1_q[KeyWords-1:1]
  )} && $stable(
      {prime0_q, prime1_q}
  ));

  prime_load_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prime_first |=> reset_seen_q || prime0_q == {$past(
      keccak_cmp_strm0_i.data
  ), $past(
      prime0_q[KeyWords-1:1]
  )} && prime1_q == {$past(
      keccak_cmp_strm1_i.data
  ), $past(
      prime1_q[KeyWords-1:1]
  )} && $stable(
      {bar0_q, bar1_q}
  ));

  keys_rotate_together_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rotate |-> state_q == StSelect && phase_q < PhaseW'(KeyWords));

  function automatic logic [KeyW-1:0] turned(input logic [KeyW-1:0] key);
    return {key[WordW-1:0], key[KeyW-1:WordW]};
  endfunction

  keys_rotate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rotate && !clear |=> reset_seen_q || {bar0_q, bar1_q, prime0_q, prime1_q} == $past(
      {turned(bar0_q), turned(bar1_q), turned(prime0_q), turned(prime1_q)}
  ));

  keys_back_in_place_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSelEnd |-> turns_q == '0 && bar0_q == bar0_start_q && bar1_q == bar1_start_q
          && prime0_q == prime0_start_q && prime1_q == prime1_start_q);

  load_counts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(bar_loads_q) == ((bar_words / KeyWords > 3) ? 3 : bar_words / KeyWords)
      && int'(prime_loads_q) == ((prime_words / KeyWords > 3) ? 3 : prime_words / KeyWords));

  // The select result from the two pass results, the keys and the R words drawn, all recorded
  // here. The passes and the keys hold during the select, so their values at its start count.
  logic [KeyW-1:0] r_words_q, sel_expect;
  logic pass_a_eq, pass_b_eq, loads_ok;
  int unsigned late_draws, sel_draws;

  assign pass_a_eq = res_a0 ^ res_a1;
  assign pass_b_eq = res_b0 ^ res_b1;
  assign loads_ok  = bar_loads_q == LoadsW'(1) && prime_loads_q == LoadsW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_words_q  <= '0;
      late_draws <= 0;
      sel_draws  <= 0;
    end else if (clear || launch) begin
      r_words_q  <= '0;
      late_draws <= 0;
      sel_draws  <= 0;
    end else begin
      if (state_q == StSelect && cmp_prng_draw_o) sel_draws <= sel_draws + 1;
      if (late_en) begin
        r_words_q  <= {prng_cmp_rand_i[RandKeyLsb+:WordW], r_words_q[KeyW-1:WordW]};
        late_draws <= late_draws + 1;
      end
    end
  end

  always_comb begin
    sel_expect = bar0_start_q ^ bar1_start_q;
    if (pass_a_eq && pass_b_eq)
      sel_expect ^= bar0_start_q ^ bar1_start_q ^ prime0_start_q ^ prime1_start_q;
    if ((pass_a_eq != pass_b_eq) || !loads_ok) sel_expect ^= r_words_q;
  end

  late_draw_in_select_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      late_en |-> state_q == StSelect && phase_q != '0);

  select_draw_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSelect |-> sel_draws == int'(phase_q) && phase_q < PhaseW'(SelDraws)
      && late_draws == ((phase_q == '0) ? 0 : int'(phase_q) - 1));

  rand_stall_counts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run && !seq_cmp_start_i && !prng_cmp_valid_i && masked |=> reset_seen_q || $stable(
      {bar_loads_q, prime_loads_q, pass_q, share_q, base0_q, base1_q}
  ));

  base_needs_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cmp_prng_draw_o && !clear |=> reset_seen_q || $stable(
      {base0_q, base1_q}
  ));

  select_draws_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSelEnd |-> sel_draws == SelDraws && late_draws == KeyWords);

  late_gadgets_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_write_q |-> sel_state);

  select_result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSelEnd && run |=> reset_seen_q || (out0_q ^ out1_q) == $past(
      sel_expect
  ));

  // key writes: one stream at a time, the output register's share as it rotates, held, zero idle
  logic [KeyWords-1:0][WordW-1:0] out0_start_q, out1_start_q;
  logic wr_valid;

  assign wr_valid = cmp_wr_strm0_o.valid || cmp_wr_strm1_o.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out0_start_q <= '0;
      out1_start_q <= '0;
    end else if (launch && seq_cmp_cmd_i.mode == CmpKeyWrite) begin
      out0_start_q <= out0_q;
      out1_start_q <= out1_q;
    end
  end

  wr_one_stream_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cmp_wr_strm0_o.valid && cmp_wr_strm1_o.valid) && (!cmp_wr_strm0_o.valid || !share_q)
      && (!cmp_wr_strm1_o.valid || share_q));

  wr_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmp_wr_strm0_o.valid || cmp_wr_strm0_o == '0)
      && (cmp_wr_strm1_o.valid || cmp_wr_strm1_o == '0));

  wr_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid |-> run && state_q == StWrite && (wr_take == wr_cmp_ready_i));

  wr_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid |-> (share_q ? cmp_wr_strm1_o.data == out1_start_q[phase_q[1:0]]
          : cmp_wr_strm0_o.data == out0_start_q[phase_q[1:0]])
          && (cmp_wr_strm0_o.strb | cmp_wr_strm1_o.strb) == '1
          && (cmp_wr_strm0_o.last || cmp_wr_strm1_o.last) == (phase_q == PhaseW'(KeyWords - 1)));

  wr_other_share_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_take |=> reset_seen_q || (share_q ? $stable(
      out0_q
  ) : $stable(
      out1_q
  )));

  wr_back_in_place_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDone && cmp_seq_done_o && $past(
      state_q
  ) == StWrite |-> out0_q == out0_start_q && out1_q == out1_start_q);

  dpk_cmp_hold_chk #(
      .Width(2 * $bits(dpk_strm_t))
  ) u_wr_held (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (seq_cmp_en_i),
      .clear_i(seq_cmp_clear_i),
      .valid_i(wr_valid),
      .take_i (wr_cmp_ready_i),
      .word_i ({cmp_wr_strm0_o, cmp_wr_strm1_o})
  );

  int unsigned wr_words;
  logic wr_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_words <= 0;
      wr_cmd_q <= 1'b0;
    end else if (clear || launch) begin
      wr_words <= 0;
      wr_cmd_q <= !clear && seq_cmp_cmd_i.mode == CmpKeyWrite;
    end else if (wr_take) begin
      wr_words <= wr_words + 1;
    end
  end

  wr_done_after_four_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_seq_done_o && wr_cmd_q |-> (key_ok ? wr_words == KeyWords : wr_words == 0));

  // the output register changes only in the select, a key load and a key write
  out_changes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear && !(run && sel_write_q) && !scratch_take && !wr_take |=> reset_seen_q || $stable(
      {out0_q, out1_q}
  ));

  // Word loads of the output register: a late select draw loads a word at the next enabled
  // cycle, a scratch word at once. The count of this checker sees the draws and the scratch port
  // only, never a pass result.
  localparam int unsigned LoadsMax = 2 ** OutLoadsW - 1;

  int unsigned job_loads;
  int unsigned sel_start_loads;
  logic pending_q, sel_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_loads <= 0;
      pending_q <= 1'b0;
    end else if (clear) begin
      job_loads <= 0;
      pending_q <= 1'b0;
    end else begin
      if (run) pending_q <= late_en;
      if (late_en || scratch_take) job_loads <= job_loads + 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_cmd_q       <= 1'b0;
      sel_start_loads <= 0;
    end else if (clear || launch) begin
      sel_cmd_q       <= !clear && seq_cmp_cmd_i.mode == CmpSelect;
      sel_start_loads <= clear ? 0 : int'(out_loads_q);
    end else if (state_q == StDone) begin
      sel_cmd_q <= 1'b0;
    end
  end

  function automatic int unsigned loads_seen(input int unsigned loads);
    return (loads > LoadsMax) ? LoadsMax : loads;
  endfunction

  out_loads_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q == sel_write_q);

  out_loads_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(out_loads_q) == loads_seen(job_loads - 32'(pending_q)));

  key_ok_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_seq_key_ok_o == key_ok && key_ok == (out_loads_q == OutLoadsW'(KeyWords)));

  select_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDone && sel_cmd_q |-> int'(out_loads_q) == loads_seen(
      sel_start_loads + KeyWords
  ));

  // a key word or beat leaves only after exactly one complete select or scratch load
  wr_needs_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid |-> out_loads_q == OutLoadsW'(KeyWords));

  key_needs_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o |-> out_loads_q == OutLoadsW'(KeyWords));

  wr_refused_ends_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run && state_q == StWrite && !key_ok |-> !wr_take ##1 (reset_seen_q || state_q == StDone));

  key_refused_ends_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run && (state_q == StKeyOut0 || state_q == StKeyOut1) && !key_ok |=>
      reset_seen_q || state_q == StDone);

  // nothing moves while disabled, and nothing is offered
  disabled_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_cmp_en_i |-> !cmp_acc_ready_o && !cmp_ct_ready_o && !cmp_keccak_ready_o
          && !cmp_scratch_ready_o && cmp_wr_strm0_o == '0 && cmp_wr_strm1_o == '0 && !key_valid_o
          && key_data_o == '0 && !cmp_prng_draw_o && !cmp_seq_done_o);

  disabled_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_cmp_en_i |=> reset_seen_q || $stable(
      {state_q, phase_q, pass_q, share_q, gadgets0, gadgets1, bar0_q, bar1_q, prime0_q, prime1_q}
  ) && $stable(
      {
        bar_loads_q,
        prime_loads_q,
        out0_q,
        out1_q,
        show0_q,
        show1_q,
        key_ctx_q,
        sel_write_q,
        res_a0,
        res_a1,
        res_b0,
        res_b1,
        out_loads_q
      }
  ));

  // a clear zeroizes every register and drops the outputs
  zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear |=> reset_seen_q || state_q == StIdle && phase_q == '0 && gadgets0 == '0
          && gadgets1 == '0 && bar0_q == '0 && bar1_q == '0 && prime0_q == '0 && prime1_q == '0
          && bar_loads_q == '0 && prime_loads_q == '0 && out0_q == '0 && out1_q == '0 && !show0_q
          && !show1_q && key_ctx_q == '0 && !sel_write_q && !res_a0 && !res_a1 && !res_b0
          && !res_b1 && out_loads_q == '0);

  clear_drops_outputs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear |-> !key_valid_o && key_data_o == '0 && cmp_wr_strm0_o == '0 && cmp_wr_strm1_o == '0
          && !cmp_prng_draw_o && !cmp_acc_ready_o && !cmp_keccak_ready_o && !cmp_scratch_ready_o);

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_cmp_en_i && seq_cmp_start_i && !seq_cmp_clear_i |-> state_q == StIdle
          || state_q == StDone);

  /* verilator lint_on SYNCASYNCNET */

  // moving cycles from start to done depend on the command and the word count only: a cycle
  // counts unless the unit is disabled or waits for randomness, a stream or a consumer
  logic wait_cycle, done_q;
  int unsigned moves, words;
  int unsigned seen_moves[logic [31:0]];
  logic [31:0] count_key;
  dpk_cmp_mode_e mode_q;

  always_comb begin
    wait_cycle = !run;
    unique case (state_q)
      StInit, StDrain, StSelect: wait_cycle |= !prng_cmp_valid_i;
      StWords: wait_cycle |= !word_take;
      StBarIn, StPrimeIn: wait_cycle |= !keccak_take;
      StKeyIn: wait_cycle |= !scratch_take;
      StWrite: wait_cycle |= key_ok && !wr_take;
      StKeyOut0, StKeyOut1: wait_cycle |= key_ok && !key_ready_i;
      StIdle, StDone: wait_cycle = 1'b1;
      default: ;
    endcase
  end

  // a key command that the load count refuses has its own length
  logic refused;

  assign refused = !key_ok
      && (mode_q == CmpKeyWrite || mode_q == CmpKeyOut || mode_q == CmpKeyLoad);
  assign count_key = {mode_q, refused, 28'(words)};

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

// one compare pass: its registers move only with its own init, word or drain advance
/* verilator lint_off UNUSEDSIGNAL */
module dpk_cmp_pass_chk
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic                   init_i,
    input logic                   take_i,
    input logic                   adv_i,
    input logic [         NW-1:0] param_l_i,
    input logic [         NW-1:0] param_n_i,
    input logic [ WordCountW-1:0] param_l_words_i,
    input logic [ WordCountW-1:0] param_m_i,
    input logic [      StrbW-1:0] ct_strb_i,
    input logic                   res0_o,
    input logic                   res1_o,
    input logic [      WordW-1:0] diff0_q,
    input logic [      WordW-1:0] diff1_q,
    input logic [      StrbW-1:0] strb_q,
    input logic [DrainCycles-1:0] valid_q,
    input logic                   eq0,
    input logic                   eq1,
    input logic                   acc0,
    input logic                   acc1,
    input logic                   fold,
    input logic [ PassWordsW-1:0] words_exp_q,
    input logic [ PassBytesW-1:0] bytes_exp_q,
    input logic [ PassWordsW-1:0] words_q,
    input logic [ PassBytesW-1:0] bytes_q
);

  localparam int unsigned StateW = 2 * WordW + StrbW + DrainCycles + 4 + 2 * PassWordsW
      + 2 * PassBytesW;

  logic [StateW-1:0] state;
  logic [PassWordsW-1:0] words_exp, words_next;
  logic [PassBytesW-1:0] bytes_exp, bytes_next;
  logic [WordW-1:0] strobed;
  logic equal;
  int bytes_sum;

  assign state = {
    diff0_q,
    diff1_q,
    strb_q,
    valid_q,
    eq0,
    eq1,
    acc0,
    acc1,
    words_q,
    bytes_q,
    words_exp_q,
    bytes_exp_q
  };
  assign words_exp = PassWordsW'(int'(param_l_words_i) + int'(param_m_i));
  assign bytes_exp = PassBytesW'((int'(param_l_i) + 7) / 8 + (int'(param_n_i) + 7) / 8);
  assign equal = acc0 ^ acc1;

  // counts as this checker sees them, saturating
  always_comb begin
    words_next = words_q;
    if (fold && words_q != '1) words_next = words_q + 1'b1;
    bytes_sum = int'(bytes_q);
    if (adv_i && valid_q[0]) bytes_sum += $countones(strb_q);
    bytes_next = (bytes_sum > 2 ** PassBytesW - 1) ? '1 : PassBytesW'(bytes_sum);
    for (int b = 0; b < int'(StrbW); b++) strobed[8*b+:8] = {8{strb_q[b]}};
  end

  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  pass_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i && !init_i && !adv_i |=> reset_seen_q || $stable(
      state
  ));

  pass_steps_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(init_i && adv_i) && (!take_i || adv_i));

  pass_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> reset_seen_q || state == '0 && !res0_o && !res1_o);

  // the init gives a fresh sharing of one and latches the expected counts
  pass_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_i && !clear_i |=> reset_seen_q || equal && words_q == '0 && bytes_q == '0
          && words_exp_q == $past(
      words_exp
  ) && bytes_exp_q == $past(
      bytes_exp
  ));

  // without an init the accumulator never turns from "not equal" to "equal"
  pass_and_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !equal && !init_i |=> reset_seen_q || !equal);

  pass_fold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i && !clear_i && valid_q[DrainCycles-1] |=> reset_seen_q || equal == ($past(
      equal
  ) && $past(
      eq0 ^ eq1
  )));

  // counts: words as they reach the accumulator, strobed bytes as they enter the tree
  pass_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i && !init_i |=> reset_seen_q || words_q == $past(
      words_next
  ));

  pass_bytes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i && !init_i |=> reset_seen_q || bytes_q == $past(
      bytes_next
  ));

  // bytes outside the strobes enter the tree as a public one
  pass_unstrobed_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[0] |-> (diff0_q | strobed) == '1 && (diff1_q & ~strobed) == '0);

  // a count that differs forces a sharing of zero
  pass_forced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (words_q != words_exp_q || bytes_q != bytes_exp_q) |-> !res0_o && !res1_o);

  pass_result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (words_q == words_exp_q && bytes_q == bytes_exp_q) |-> res0_o == acc0 && res1_o == acc1);

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dpk_cmp_pass dpk_cmp_pass_chk u_pass_chk (.*);

// key port rules of the formal proof, as concurrent properties
/* verilator lint_off UNUSEDSIGNAL */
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
    input logic                                     launch,
    input logic           [KeyWords-1:0][WordW-1:0] out0_q,
    input logic           [KeyWords-1:0][WordW-1:0] out1_q,
    input logic           [    CtxW-1:0]            key_ctx_q,
    input logic                                     show0_q,
    input logic                                     show1_q,
    input logic           [  PhaseW-1:0]            phase_q,
    input logic                                     key_ok
);

  logic clear, give, stop, key_mode_q, load_mode_q, owed1_q, gave0_q, gave1_q, withdrawn_q;
  logic key_open_q, stopped_q, key_cmd;
  logic [1:0] taken_q;
  logic [KeyWords-1:0][WordW-1:0] share0_q, share1_q;
  logic [CtxW-1:0] ctx_q;

  assign clear = seq_cmp_en_i && seq_cmp_clear_i;
  assign give = key_valid_o && key_ready_i;
  assign stop = key_open_q && !seq_cmp_en_i;
  assign key_cmd = (seq_cmp_cmd_i.mode == CmpKeyOut) || (seq_cmp_cmd_i.mode == CmpKeyLoad);

  // scratch words of a key load, and the beats given since the command started
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_mode_q <= 1'b0;
      load_mode_q <= 1'b0;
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
      load_mode_q <= 1'b0;
      owed1_q <= 1'b0;
      withdrawn_q <= 1'b1;
      key_open_q <= 1'b0;
      stopped_q <= 1'b0;
    end else if (launch) begin
      key_mode_q <= key_cmd;
      load_mode_q <= (seq_cmp_cmd_i.mode == CmpKeyLoad);
      taken_q <= '0;
      ctx_q <= host_cmp_ctx_i;
      owed1_q <= 1'b0;
      gave0_q <= 1'b0;
      gave1_q <= 1'b0;
      withdrawn_q <= 1'b0;
      key_open_q <= key_cmd;
      share0_q <= out0_q;
      share1_q <= out1_q;
    end else begin
      if (cmp_seq_done_o) key_open_q <= 1'b0;
      if (stop) begin
        withdrawn_q <= 1'b1;
        stopped_q   <= 1'b1;
      end
      if (cmp_scratch_ready_o) begin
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

  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  key_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !key_valid_o |-> key_data_o == '0 && key_ctx_o == '0 && !key_share_o);

  // share 0 of the previous cycle was taken
  logic gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gap_q <= 1'b0;
    else gap_q <= give && !key_share_o;
  end

  key_offer_between_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_valid_o |-> taken_q == '0 && !launch);

  key_ctx_fixed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q inside {StIdle, StDone}) |-> host_cmp_ctx_i == ctx_q);

  key_beats_as_started_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o |-> key_data_o == (key_share_o ? share1_q : share0_q));

  key_state_in_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StKeyIn |-> key_mode_q && load_mode_q && phase_q == PhaseW'(taken_q)
      && !gave0_q && !gave1_q && !owed1_q);

  key_state_out0_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StKeyOut0 |-> show0_q && !show1_q && key_ctx_q == ctx_q && !gave0_q && !gave1_q
      && !owed1_q && key_mode_q && taken_q == '0 && out0_q == share0_q && out1_q == share1_q);

  key_state_gap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StKeyGap |-> !show0_q && !show1_q && key_ctx_q == '0 && owed1_q && gave0_q
      && !gave1_q && (gap_q || stopped_q) && key_mode_q && taken_q == '0 && out0_q == share0_q
      && out1_q == share1_q);

  key_state_out1_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StKeyOut1 |-> show1_q && !show0_q && key_ctx_q == ctx_q && owed1_q && gave0_q
      && !gave1_q && key_mode_q && taken_q == '0 && out0_q == share0_q && out1_q == share1_q);

  // a key command ends with both beats given, or with none when the load count refuses the key
  key_state_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDone && key_mode_q |-> gave0_q && gave1_q || !gave0_q && !gave1_q && !key_ok);

  key_mode_states_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (key_mode_q ? (state_q inside {StKeyIn, StKeyOut0, StKeyGap, StKeyOut1, StDone})
       : (!(state_q inside {StKeyIn, StKeyOut0, StKeyGap, StKeyOut1}) && !owed1_q))
      && (!load_mode_q || key_mode_q)
      && (!withdrawn_q || stopped_q || state_q == StIdle && !key_mode_q)
      && (!stopped_q || key_open_q && withdrawn_q)
      && (!key_open_q || (key_mode_q && !withdrawn_q || stopped_q) && state_q != StIdle)
      && (!key_mode_q || state_q == StDone || key_open_q)
      && (state_q == StKeyGap || state_q == StIdle || !gap_q));

  key_in_port_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o |-> key_mode_q && (key_share_o ? state_q == StKeyOut1 : state_q == StKeyOut0));

  key_share1_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o |-> key_share_o == owed1_q && key_ctx_o == ctx_q && key_ctx_o == host_cmp_ctx_i);

  // the port carries the output register only, one share at a time
  key_share0_is_output_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o && !key_share_o |-> key_data_o == out0_q);

  key_share1_is_output_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_o && key_share_o |-> key_data_o == out1_q);

  key_never_both_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(show0_q && show1_q) && (state_q != StKeyGap || !show0_q && !show1_q));

  key_loaded_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_mode_q && (state_q == StKeyOut0 || state_q == StKeyGap || state_q == StKeyOut1)
      |-> out0_q == share0_q && out1_q == share1_q);

  key_output_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == StKeyOut0 || state_q == StKeyGap || state_q == StKeyOut1) && !clear |=>
      reset_seen_q || $stable(
      out0_q
  ) && $stable(
      out1_q
  ));

  key_gap_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      give && !key_share_o |=> reset_seen_q || !key_valid_o && key_data_o == '0);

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
      cmp_seq_done_o && key_mode_q |-> gave0_q && gave1_q || !gave0_q && !gave1_q && !key_ok);

  key_registers_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (show0_q || show1_q || key_ctx_q == '0) && (!show0_q || state_q == StKeyOut0)
      && (!show1_q || state_q == StKeyOut1));

  // the port is low throughout reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      key_low_in_reset_a :
      assert (!key_valid_o && key_data_o == '0 && key_ctx_o == '0 && !key_share_o)
      else $error("cmp: key port not low in reset");
    end
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dpk_cmp dpk_cmp_key_chk u_cmp_key_chk (.*);

// A word offered and not taken is offered again unchanged at the next enabled tick, unless a clear
// empties the source there. While the enable is low the source may withdraw it, as the route does
// when a job stops, and the word is kept here because ticks with the enable low can come between.
module dpk_cmp_hold_chk #(
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic             clear_i,
    input logic             valid_i,
    input logic             take_i,
    input logic [Width-1:0] word_i
);

  logic held_q;
  logic [Width-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      word_q <= '0;
    end else if (en_i) begin
      held_q <= valid_i && !take_i && !clear_i;
      word_q <= word_i;
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  word_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q && en_i && !clear_i |-> valid_i && word_i == word_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule
// the select's result from what the passes and the key loads took at the ports
/* verilator lint_off UNUSEDSIGNAL */
module dpk_cmp_result_chk
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    seq_cmp_en_i,
    input logic                                    seq_cmp_clear_i,
    input logic                                    seq_cmp_start_i,
    input dpk_cmp_cmd_t                            seq_cmp_cmd_i,
    input dpk_param_t                              seq_all_param_i,
    input logic                                    cmp_seq_done_o,
    input dpk_strm_t                               acc_cmp_strm0_i,
    input dpk_strm_t                               acc_cmp_strm1_i,
    input logic                                    cmp_acc_ready_o,
    input dpk_strm_t                               ct_cmp_strm_i,
    input dpk_strm_t                               keccak_cmp_strm0_i,
    input dpk_strm_t                               keccak_cmp_strm1_i,
    input logic                                    cmp_keccak_ready_o,
    input logic         [RandSampW-1:0]            prng_cmp_rand_i,
    input logic                                    cmp_prng_draw_o,
    input logic         [ KeyWords-1:0][WordW-1:0] out0_q,
    input logic         [ KeyWords-1:0][WordW-1:0] out1_q
);

  // the command from its start to its first done
  logic clear, start, finish, busy_q;
  dpk_cmp_mode_e mode_q;
  dpk_cmp_pass_e pass_q;

  assign clear  = seq_cmp_en_i && seq_cmp_clear_i;
  assign start  = seq_cmp_en_i && !seq_cmp_clear_i && seq_cmp_start_i;
  assign finish = busy_q && cmp_seq_done_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      mode_q <= CmpInit;
      pass_q <= CmpPassA;
    end else if (clear) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q <= 1'b1;
      mode_q <= seq_cmp_cmd_i.mode;
      pass_q <= seq_cmp_cmd_i.pass;
    end else if (finish) begin
      busy_q <= 1'b0;
    end
  end

  // each pass: strobed bytes equal so far, words and strobed bytes taken, and the counts of the
  // parameters at the init's draw, which saturate as the unit's do
  logic [1:0] equal_q;
  logic [1:0][PassWordsW-1:0] words_q, words_exp_q;
  logic [1:0][PassBytesW-1:0] bytes_q, bytes_exp_q;
  logic word_equal, init;
  int unsigned strobed, bytes_sum;

  assign init = busy_q && mode_q == CmpInit && cmp_prng_draw_o;

  always_comb begin
    word_equal = 1'b1;
    strobed = 0;
    for (int b = 0; b < int'(StrbW); b++) begin
      if (ct_cmp_strm_i.strb[b]) begin
        strobed++;
        if ((acc_cmp_strm0_i.data[8*b+:8] ^ acc_cmp_strm1_i.data[8*b+:8])
            != ct_cmp_strm_i.data[8*b+:8]) begin
          word_equal = 1'b0;
        end
      end
    end
    bytes_sum = int'(bytes_q[pass_q]) + strobed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || clear) begin
      equal_q     <= '0;
      words_q     <= '0;
      bytes_q     <= '0;
      words_exp_q <= '0;
      bytes_exp_q <= '0;
    end else if (init) begin
      equal_q[pass_q] <= 1'b1;
      words_q[pass_q] <= '0;
      bytes_q[pass_q] <= '0;
      words_exp_q[pass_q] <= PassWordsW'(int'(seq_all_param_i.l_words) + int'(seq_all_param_i.m));
      bytes_exp_q[pass_q] <= PassBytesW'((int'(seq_all_param_i.l) + 7) / 8
                                         + (int'(seq_all_param_i.n) + 7) / 8);
    end else if (cmp_acc_ready_o) begin
      equal_q[pass_q] <= equal_q[pass_q] && word_equal;
      if (words_q[pass_q] != '1) words_q[pass_q] <= words_q[pass_q] + 1'b1;
      bytes_q[pass_q] <= (bytes_sum > 2 ** PassBytesW - 1) ? '1 : PassBytesW'(bytes_sum);
    end
  end

  // K_bar and K' of the first load after a clear, the loads, and R from the select's draws
  logic [KeyW-1:0] bar_q, prime_q, r_q, expect_key;
  logic [1:0] bar_loads_q, prime_loads_q;
  int unsigned taken_q, draws_q;
  logic bar_step, prime_step, equal_a, equal_b, loads_once;

  assign bar_step   = busy_q && mode_q == CmpKeyBar;
  assign prime_step = busy_q && mode_q == CmpKeyPrime;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || clear) begin
      bar_q         <= '0;
      prime_q       <= '0;
      bar_loads_q   <= '0;
      prime_loads_q <= '0;
      taken_q       <= 0;
      r_q           <= '0;
      draws_q       <= 0;
    end else if (start) begin
      taken_q <= 0;
      draws_q <= 0;
      r_q     <= '0;
    end else begin
      if (cmp_keccak_ready_o) begin
        taken_q <= taken_q + 1;
        if (bar_step && bar_loads_q == '0 && taken_q < KeyWords) begin
          bar_q[WordW*taken_q+:WordW] <= keccak_cmp_strm0_i.data ^ keccak_cmp_strm1_i.data;
        end
        if (prime_step && prime_loads_q == '0 && taken_q < KeyWords) begin
          prime_q[WordW*taken_q+:WordW] <= keccak_cmp_strm0_i.data ^ keccak_cmp_strm1_i.data;
        end
        if (bar_step && taken_q == KeyWords - 1 && bar_loads_q != 2'd2) begin
          bar_loads_q <= bar_loads_q + 1'b1;
        end
        if (prime_step && taken_q == KeyWords - 1 && prime_loads_q != 2'd2) begin
          prime_loads_q <= prime_loads_q + 1'b1;
        end
      end
      if (busy_q && mode_q == CmpSelect && cmp_prng_draw_o) begin
        draws_q <= draws_q + 1;
        if (draws_q >= 1 && draws_q <= KeyWords) begin
          r_q[WordW*(draws_q-1)+:WordW] <= prng_cmp_rand_i[RandKeyLsb+:WordW];
        end
      end
    end
  end

  assign equal_a = equal_q[CmpPassA] && words_q[CmpPassA] == words_exp_q[CmpPassA]
      && bytes_q[CmpPassA] == bytes_exp_q[CmpPassA];
  assign equal_b = equal_q[CmpPassB] && words_q[CmpPassB] == words_exp_q[CmpPassB]
      && bytes_q[CmpPassB] == bytes_exp_q[CmpPassB];
  assign loads_once = bar_loads_q == 2'd1 && prime_loads_q == 2'd1;
  assign expect_key = bar_q ^ ((equal_a && equal_b) ? (bar_q ^ prime_q) : '0)
      ^ (((equal_a != equal_b) || !loads_once) ? r_q : '0);

  /* verilator lint_off SYNCASYNCNET */

  select_gives_prime_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish && mode_q == CmpSelect && equal_a && equal_b && loads_once |->
      (out0_q ^ out1_q) == prime_q);

  select_gives_bar_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish && mode_q == CmpSelect && !equal_a && !equal_b && loads_once |->
      (out0_q ^ out1_q) == bar_q);

  select_hides_bar_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish && mode_q == CmpSelect && (equal_a != equal_b) && loads_once |->
      (out0_q ^ out1_q) == (bar_q ^ r_q));

  select_infected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish && mode_q == CmpSelect && !loads_once |-> (out0_q ^ out1_q) == expect_key
      && draws_q == SelDraws);

  key_load_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish && (mode_q == CmpKeyBar || mode_q == CmpKeyPrime) |-> taken_q == KeyWords);

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dpk_cmp dpk_cmp_result_chk u_cmp_result_chk (.*);
