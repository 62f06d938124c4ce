module dpk_cmp
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         seq_cmp_en_i,
    input  logic                         seq_cmp_clear_i,
    input  logic                         seq_cmp_start_i,
    input  dpk_cmp_cmd_t                 seq_cmp_cmd_i,
    // the sizes come with the stream's last word, and the share-1 copies of valid, last and strb
    // move in lockstep with share 0, so these inputs are read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input  dpk_param_t                   seq_all_param_i,
    output logic                         cmp_seq_done_o,
    input  dpk_strm_t                    acc_cmp_strm0_i,
    input  dpk_strm_t                    acc_cmp_strm1_i,
    output logic                         cmp_acc_ready_o,
    input  dpk_strm_t                    ct_cmp_strm_i,
    output logic                         cmp_ct_ready_o,
    input  dpk_strm_t                    scratch_cmp_strm0_i,
    input  dpk_strm_t                    scratch_cmp_strm1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         cmp_scratch_ready_o,
    output dpk_strm_t                    cmp_scratch_strm0_o,
    output dpk_strm_t                    cmp_scratch_strm1_o,
    input  logic                         scratch_cmp_ready_i,
    input  logic         [     CtxW-1:0] host_cmp_ctx_i,
    output logic                         key_valid_o,
    input  logic                         key_ready_i,
    output logic         [     KeyW-1:0] key_data_o,
    output logic         [     CtxW-1:0] key_ctx_o,
    output logic                         key_share_o,
    // a draw takes the whole field and the bits above the last slice are spare
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [RandSampW-1:0] prng_cmp_rand_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         prng_cmp_valid_i,
    output logic                         cmp_prng_draw_o
);

  if (RandUsedW > RandSampW) begin : gen_rand_fit
    $error("randomness slices exceed the sampling field");
  end

  // control
  dpk_cmp_state_e state_q, state_d;
  logic [KeyIdxW-1:0] word_q;
  logic [ DrainW-1:0] drain_q;
  logic run, clear, start;
  logic in_both, word_take, tree_adv, init_adv, sel_adv, draw;
  logic scratch_take, out_give, key_give, word_last;

  assign run = seq_cmp_en_i && !seq_cmp_clear_i;
  assign clear = seq_cmp_en_i && seq_cmp_clear_i;
  assign start = run && seq_cmp_start_i;

  // compared words, both streams together
  assign in_both = acc_cmp_strm0_i.valid && ct_cmp_strm_i.valid;
  assign word_take = run && (state_q == StWords) && prng_cmp_valid_i && in_both;
  assign cmp_acc_ready_o = word_take;
  assign cmp_ct_ready_o = word_take;

  // every masked step draws, and waits for the draw
  assign tree_adv = word_take || (run && (state_q == StDrain) && prng_cmp_valid_i);
  assign init_adv = run && (state_q == StInit) && prng_cmp_valid_i;
  assign sel_adv = run && (state_q == StSelMul) && prng_cmp_valid_i;
  assign draw = tree_adv || init_adv || sel_adv;
  assign cmp_prng_draw_o = draw;

  // key words from the scratch, and the outgoing handshakes
  assign cmp_scratch_ready_o = run
      && ((state_q == StSelKeep) || (state_q == StSelTake) || (state_q == StKeyIn));
  assign scratch_take = cmp_scratch_ready_o && scratch_cmp_strm0_i.valid;
  assign out_give = cmp_scratch_strm0_o.valid && scratch_cmp_ready_i;
  assign key_give = key_valid_o && key_ready_i;
  assign word_last = (word_q == KeyIdxW'(KeyWords - 1));

  assign cmp_seq_done_o = seq_cmp_en_i && (state_q == StDone);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle, StDone: begin
        if (start) begin
          unique case (seq_cmp_cmd_i.mode)
            CmpInit:   state_d = StInit;
            CmpWords:  state_d = StWords;
            CmpSelect: state_d = StSelKeep;
            default:   state_d = StKeyIn;
          endcase
        end
      end
      StInit:    if (init_adv) state_d = StDone;
      StWords:   if (word_take && ct_cmp_strm_i.last) state_d = StDrain;
      StDrain: begin
        if (tree_adv && (drain_q == DrainW'(DrainCycles - 1))) state_d = StDone;
      end
      StSelKeep: if (scratch_take && word_last) state_d = StSelTake;
      StSelTake: if (scratch_take) state_d = StSelMul;
      StSelMul:  if (sel_adv) state_d = StSelXor;
      StSelXor:  state_d = StSelOut;
      StSelOut:  if (out_give) state_d = word_last ? StDone : StSelTake;
      StKeyIn:   if (scratch_take && word_last) state_d = StKeyOut0;
      StKeyOut0: if (key_give) state_d = StKeyGap;
      StKeyGap:  state_d = StKeyOut1;
      StKeyOut1: if (key_give) state_d = StDone;
      default:   state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= StIdle;
    else if (clear || run) state_q <= clear ? StIdle : state_d;
  end

  // word index of the key words, and the drain count
  logic word_en, drain_en;

  assign word_en = clear || start || (scratch_take && (state_q != StSelTake))
      || ((state_q == StSelOut) && out_give);
  assign drain_en = clear || start || ((state_q == StDrain) && tree_adv);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) word_q <= '0;
    else if (word_en) word_q <= (clear || start) ? '0 : word_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_q <= '0;
    else if (drain_en) drain_q <= (clear || start) ? '0 : drain_q + 1'b1;
  end

  // inverted difference; bytes outside strb enter as a public one
  logic [WordW-1:0] x0_d, x1_d, x0_q, x1_q;
  logic [DrainCycles-1:0] vld_q;

  always_comb begin
    x0_d = '1;
    x1_d = '0;
    if (word_take) begin
      for (int b = 0; b < int'(StrbW); b++) begin
        if (ct_cmp_strm_i.strb[b]) begin
          x0_d[8*b+:8] = ~(acc_cmp_strm0_i.data[8*b+:8] ^ ct_cmp_strm_i.data[8*b+:8]);
          x1_d[8*b+:8] = acc_cmp_strm1_i.data[8*b+:8];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x0_q  <= '0;
      x1_q  <= '0;
      vld_q <= '0;
    end else if (clear || tree_adv) begin
      x0_q  <= clear ? '0 : x0_d;
      x1_q  <= clear ? '0 : x1_d;
      vld_q <= clear ? '0 : {vld_q[DrainCycles-2:0], word_take};
    end
  end

  // masked zero test of the word
  logic eq0, eq1;

  dpk_cmp_zero u_zero (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (tree_adv),
      .clear_i(clear),
      .x0_i   (x0_q),
      .x1_i   (x1_q),
      .rand_i (prng_cmp_rand_i[RandTreeLsb+:RandTreeW]),
      .all0_o (eq0),
      .all1_o (eq1)
  );

  // masked accumulator; the init step ands two public ones, which leaves a fresh sharing of one
  logic acc0, acc1, acc_en, acc_init;

  assign acc_init = (state_q == StInit);
  assign acc_en   = init_adv || (tree_adv && vld_q[DrainCycles-1]);

  dpk_hpc3_and #(
      .Width(1)
  ) u_acc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (acc_en),
      .clear_i(clear),
      .a0_i   (acc_init || acc0),
      .a1_i   (!acc_init && acc1),
      .b0_i   (acc_init || eq0),
      .b1_i   (!acc_init && eq1),
      .rand_i (prng_cmp_rand_i[RandAccLsb+:RandAccW]),
      .q0_o   (acc0),
      .q1_o   (acc1)
  );

  // key words, K' in the select and K on the way to the port
  logic [KeyWords-1:0][WordW-1:0] hold0_q, hold1_q;
  logic [KeyWords-1:0][WordW-1:0] hold0_d, hold1_d;
  logic hold_en, hold0_out, load1_q;

  always_comb begin
    hold0_d = hold0_q;
    hold1_d = hold1_q;
    if (scratch_take && (state_q != StSelTake)) begin
      hold0_d[word_q] = scratch_cmp_strm0_i.data;
      hold1_d[word_q] = scratch_cmp_strm1_i.data;
    end
    if (state_q == StSelXor) begin
      hold0_d[word_q] = '0;
      hold1_d[word_q] = '0;
    end
    if (hold0_out) hold0_d = '0;
    if (load1_q) hold1_d = '0;
  end

  assign hold0_out = (state_q == StKeyOut0) && key_give;
  assign hold_en = clear || (run && ((scratch_take && (state_q != StSelTake))
      || (state_q == StSelXor) || hold0_out || load1_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold0_q <= '0;
      hold1_q <= '0;
    end else if (hold_en) begin
      hold0_q <= clear ? '0 : hold0_d;
      hold1_q <= clear ? '0 : hold1_d;
    end
  end

  // select: K = K' xor (not equal and (K' xor K_bar)), one word at a time
  logic [WordW-1:0] diff0_q, diff1_q, sel0, sel1, out0_q, out1_q;
  logic diff_en, out_en, out_valid_q, out_last_q;

  assign diff_en = clear || (run && (((state_q == StSelTake) && scratch_take) || sel_adv));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff0_q <= '0;
      diff1_q <= '0;
    end else if (diff_en) begin
      diff0_q <= (clear || sel_adv) ? '0 : hold0_q[word_q] ^ scratch_cmp_strm0_i.data;
      diff1_q <= (clear || sel_adv) ? '0 : hold1_q[word_q] ^ scratch_cmp_strm1_i.data;
    end
  end

  dpk_hpc3_and #(
      .Width(WordW)
  ) u_sel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (sel_adv),
      .clear_i(clear),
      .a0_i   ({WordW{!acc0}}),
      .a1_i   ({WordW{acc1}}),
      .b0_i   (diff0_q),
      .b1_i   (diff1_q),
      .rand_i (prng_cmp_rand_i[RandSelLsb+:RandSelW]),
      .q0_o   (sel0),
      .q1_o   (sel1)
  );

  assign out_en = clear || (run && ((state_q == StSelXor) || out_give));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out0_q      <= '0;
      out1_q      <= '0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (out_en) begin
      out0_q      <= (state_q == StSelXor) && !clear ? hold0_q[word_q] ^ sel0 : '0;
      out1_q      <= (state_q == StSelXor) && !clear ? hold1_q[word_q] ^ sel1 : '0;
      out_valid_q <= (state_q == StSelXor) && !clear;
      out_last_q  <= (state_q == StSelXor) && !clear && word_last;
    end
  end

  // the output offers a word only while enabled, so no transfer goes unseen
  always_comb begin
    cmp_scratch_strm0_o = '0;
    cmp_scratch_strm1_o = '0;
    if (run && out_valid_q) begin
      cmp_scratch_strm0_o = '{valid: 1'b1, last: out_last_q, strb: '1, data: out0_q};
      cmp_scratch_strm1_o = '{valid: 1'b1, last: out_last_q, strb: '1, data: out1_q};
    end
  end

  // key port: share 0 leaves from its hold register and share 1 from a register of its own,
  // which stays zero until share 0 has been taken and cleared, so the merge onto the bus never
  // sees both shares
  logic [KeyW-1:0] key1_q;
  logic [CtxW-1:0] key_ctx_q;
  logic key_valid_q, key_share_q, show0_q, key_load0, key_en, load_en;

  assign key_load0 = (state_q == StKeyIn) && scratch_take && word_last;
  assign load_en = clear || run;
  assign key_en = clear || key_load0 || (run && load1_q) || key_give;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) load1_q <= 1'b0;
    else if (load_en) load1_q <= !clear && (state_q == StKeyOut0) && key_give;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key1_q      <= '0;
      key_ctx_q   <= '0;
      key_valid_q <= 1'b0;
      key_share_q <= 1'b0;
      show0_q     <= 1'b0;
    end else if (key_en) begin
      key1_q      <= (!clear && load1_q) ? hold1_q : '0;
      key_ctx_q   <= (clear || key_give) ? '0 : host_cmp_ctx_i;
      key_valid_q <= !clear && !key_give;
      key_share_q <= !clear && !key_give && load1_q;
      show0_q     <= !clear && key_load0;
    end
  end

  assign key_valid_o = run && key_valid_q;
  assign key_data_o  = run ? (({KeyW{show0_q}} & hold0_q) | key1_q) : '0;
  assign key_ctx_o   = run ? key_ctx_q : '0;
  assign key_share_o = run && key_share_q;

endmodule
