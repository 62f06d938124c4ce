// the checker takes whole ports and internal arrays and reads only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
module dpk_rs_chk
  import dpk_pkg::*;
  import dpk_gf_pkg::*;
  import dpk_rs_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          seq_rs_en_i,
    input logic                          seq_rs_clear_i,
    input logic                          seq_rs_start_i,
    input dpk_rs_cmd_t                   seq_rs_cmd_i,
    input dpk_param_t                    seq_all_param_i,
    input logic                          rs_seq_done_o,
    input dpk_sym_t                      rm_rs_sym0_i,
    input dpk_sym_t                      rm_rs_sym1_i,
    input logic                          rs_rm_ready_o,
    input dpk_sym_t                      rs_rm_sym0_o,
    input dpk_sym_t                      rs_rm_sym1_o,
    input logic                          rm_rs_ready_i,
    input dpk_strm_t                     scratch_rs_strm0_i,
    input dpk_strm_t                     scratch_rs_strm1_i,
    input logic                          rs_scratch_ready_o,
    input dpk_strm_t                     rs_scratch_strm0_o,
    input dpk_strm_t                     rs_scratch_strm1_o,
    input logic                          scratch_rs_ready_i,
    input logic                          prng_rs_valid_i,
    input logic                          rs_prng_draw_o,
    input dpk_rs_state_e                 state_q,
    input logic          [  SymIdxW-1:0] idx_q,
    input logic          [   CoefIdxW:0] grp_q,
    input logic          [    StepW-1:0] step_q,
    input logic          [    StepW-1:0] step_copy_q       [StepCopies],
    input logic                          adv,
    input logic                          sym_take,
    input logic                          word_take,
    input gf_t                           sym0_q            [     N1Max],
    input gf_t                           sym1_q            [     N1Max],
    input gf_t                           syn0_q            [    SynMax],
    input gf_t                           syn1_q            [    SynMax],
    input gf_t                           lam0_q            [    LamLen],
    input gf_t                           lam1_q            [    LamLen],
    input gf_t                           bb0_q             [    LamLen],
    input gf_t                           bb1_q             [    LamLen],
    input gf_t                           omg0_q            [  DeltaMax],
    input gf_t                           omg1_q            [  DeltaMax],
    input gf_t                           acc0_q            [  PubLanes],
    input gf_t                           acc1_q            [  PubLanes],
    input gf_t                           gam0_q,
    input gf_t                           gam1_q,
    input gf_t                           dsc0_q,
    input gf_t                           dsc1_q,
    input gf_t                           kc0_q,
    input gf_t                           kc1_q,
    input logic          [ZeroRandW-1:0] zero_rand         [ChienLanes]
);

  // steps and handshakes, from the ports and the state
  logic masked, sym_give, word_give, done_q;

  assign masked = (state_q == StBmDsc) || (state_q == StBmZero) || (state_q == StBmUpd)
      || (state_q == StOmega) || (state_q == StForney);
  assign sym_give = rs_rm_sym0_o.valid && rm_rs_ready_i;
  assign word_give = rs_scratch_strm0_o.valid && scratch_rs_ready_i;

  // secret storage folded to one bit per share domain
  logic secret0, secret1;
  logic idx_is_last;

  assign idx_is_last = (8'(idx_q) == seq_all_param_i.n1 - 8'd1);

  always_comb begin
    secret0 = |{gam0_q, dsc0_q, kc0_q};
    secret1 = |{gam1_q, dsc1_q, kc1_q};
    for (int i = 0; i < N1Max; i++) begin
      secret0 |= |sym0_q[i];
      secret1 |= |sym1_q[i];
    end
    for (int i = 0; i < SynMax; i++) begin
      secret0 |= |syn0_q[i];
      secret1 |= |syn1_q[i];
    end
    for (int i = 0; i < LamLen; i++) begin
      secret0 |= |{lam0_q[i], bb0_q[i]};
      secret1 |= |{lam1_q[i], bb1_q[i]};
    end
    for (int i = 0; i < DeltaMax; i++) begin
      secret0 |= |omg0_q[i];
      secret1 |= |omg1_q[i];
    end
    for (int i = 0; i < PubLanes; i++) begin
      secret0 |= |acc0_q[i];
      secret1 |= |acc1_q[i];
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

  // randomness: a draw needs valid, and happens only in the masked steps
  draw_needs_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_prng_draw_o |-> prng_rs_valid_i);

  draw_only_masked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_prng_draw_o |-> masked && seq_rs_en_i && !seq_rs_clear_i);

  masked_step_draws_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) masked && adv |-> rs_prng_draw_o);

  // a masked step without an offer holds its position and the registers its gadgets feed
  logic rand_stall;

  assign rand_stall = masked && seq_rs_en_i && !seq_rs_clear_i && !seq_rs_start_i
      && !prng_rs_valid_i;

  rand_stall_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rand_stall |=> reset_seen_q || $stable(
      {state_q, idx_q, grp_q, step_q, gam0_q, gam1_q, dsc0_q, dsc1_q, kc0_q, kc1_q}
  ) && !rs_seq_done_o);

  // share domains move in lockstep
  in_sym_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_rs_sym0_i.valid == rm_rs_sym1_i.valid);

  out_sym_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_rm_sym0_o.valid == rs_rm_sym1_o.valid && rs_rm_sym0_o.last == rs_rm_sym1_o.last);

  out_word_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_scratch_strm0_o.valid == rs_scratch_strm1_o.valid
          && rs_scratch_strm0_o.last == rs_scratch_strm1_o.last
          && rs_scratch_strm0_o.strb == rs_scratch_strm1_o.strb);

  // outputs held until taken, and zero while not valid
  out_sym_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_rm_sym0_o.valid && !rm_rs_ready_i && seq_rs_en_i && !seq_rs_clear_i
          |=> reset_seen_q || !seq_rs_en_i || seq_rs_clear_i || ($stable(
      rs_rm_sym0_o
  ) && $stable(
      rs_rm_sym1_o
  )));

  out_word_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_scratch_strm0_o.valid && !scratch_rs_ready_i && seq_rs_en_i && !seq_rs_clear_i
          |=> reset_seen_q || !seq_rs_en_i || seq_rs_clear_i
          || ($stable(
      rs_scratch_strm0_o
  ) && $stable(
      rs_scratch_strm1_o
  )));

  out_sym_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rs_rm_sym0_o.valid |-> rs_rm_sym0_o == '0 && rs_rm_sym1_o == '0);

  out_word_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rs_scratch_strm0_o.valid |-> rs_scratch_strm0_o == '0 && rs_scratch_strm1_o == '0);

  strb_low_contiguous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_scratch_strm0_o.valid |-> ((rs_scratch_strm0_o.strb + 1'b1) & rs_scratch_strm0_o.strb) == '0
          && rs_scratch_strm0_o.strb != '0 && (rs_scratch_strm0_o.last
          || rs_scratch_strm0_o.strb == '1));

  // the last received symbol comes with the count
  in_last_on_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_take |-> rm_rs_sym0_i.last == idx_is_last);

  // readies only in their own steps
  sym_ready_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_rm_ready_o |-> state_q == StRecv);

  word_ready_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_scratch_ready_o |-> state_q == StEncIn);

  // no movement while disabled
  disabled_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_rs_en_i |=> reset_seen_q || $stable(
      state_q
  ) && $stable(
      secret0
  ) && $stable(
      secret1
  ));

  // a clear leaves every secret register at zero
  zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_rs_en_i && seq_rs_clear_i |=> reset_seen_q || !secret0 && !secret1 && state_q == StIdle);

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_rs_en_i && seq_rs_start_i && !seq_rs_clear_i |-> state_q == StIdle || state_q == StDone);

  // the step copies of the public lanes never leave the step register
  for (genvar c = 0; c < StepCopies; c++) begin : g_step_copy
    step_copy_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) step_copy_q[c] == step_q)
    else $error("rs: step copy %0d holds %0d, the step register %0d", c, step_copy_q[c], step_q);
  end

  /* verilator lint_on SYNCASYNCNET */

  // the count of moving cycles from start to done depends on the mode and the sizes only
  logic progress;
  int unsigned moves;
  int unsigned seen_moves[logic [31:0]];
  logic [31:0] size_key;

  assign progress = adv && !((state_q == StRecv) && !sym_take)
      && !((state_q == StEncIn) && !word_take) && !((state_q == StOut) && !word_give)
      && !((state_q == StEncOut) && !sym_give) && (state_q != StIdle) && (state_q != StDone);
  logic encode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) encode_q <= 1'b0;
    else if (seq_rs_en_i && seq_rs_start_i) encode_q <= (seq_rs_cmd_i.mode == RsEncode);
  end

  assign size_key = {
    7'(encode_q), seq_all_param_i.n1, seq_all_param_i.k, 3'b000, seq_all_param_i.delta
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moves <= 0;
    end else if (seq_rs_en_i && (seq_rs_clear_i || seq_rs_start_i)) begin
      moves <= 0;
    end else begin
      if (progress) moves <= moves + 1;
      if (rs_seq_done_o && !done_q) begin
        if (seen_moves.exists(size_key)) begin
          constant_count_a :
          assert (seen_moves[size_key] == moves)
          else
            $error(
                "rs: %0d moving cycles, %0d before at the same sizes", moves, seen_moves[size_key]
            );
        end else begin
          seen_moves[size_key] = moves;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_q <= 1'b0;
    else done_q <= rs_seq_done_o;
  end

  // zero tests never share randomness: equal slices on eight draws in a row mean one slice feeds
  // two gadgets, since two independent 14-bit slices agree by chance about once in 2^112 such runs
  localparam int unsigned SameRunMax = 8;
  logic [3:0] same_run_q[ChienLanes][ChienLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < ChienLanes; a++)
      for (int b = 0; b < ChienLanes; b++) same_run_q[a][b] <= '0;
    end else if (rs_prng_draw_o && state_q == StForney) begin
      for (int a = 0; a < ChienLanes; a++) begin
        for (int b = a + 1; b < ChienLanes; b++) begin
          if (zero_rand[a] == zero_rand[b]) same_run_q[a][b] <= same_run_q[a][b] + 1'b1;
          else same_run_q[a][b] <= '0;
        end
      end
    end
  end

  for (genvar a = 0; a < ChienLanes; a++) begin : g_rand_a
    for (genvar b = a + 1; b < ChienLanes; b++) begin : g_rand_b
      assert property (@(posedge clk_i) disable iff (!rst_ni) same_run_q[a][b] < 4'(SameRunMax))
      else $error("zero tests %0d and %0d take the same random bits", a, b);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dpk_rs dpk_rs_chk u_rs_chk (.*);
