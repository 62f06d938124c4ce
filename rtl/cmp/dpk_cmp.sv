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
    // the passes read four fields, and the share-1 copies of valid, last and strb move in lockstep
    // with share 0, so these inputs are read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input  dpk_param_t                   seq_all_param_i,
    output logic                         cmp_seq_done_o,
    input  dpk_strm_t                    acc_cmp_strm0_i,
    input  dpk_strm_t                    acc_cmp_strm1_i,
    output logic                         cmp_acc_ready_o,
    input  dpk_strm_t                    ct_cmp_strm_i,
    output logic                         cmp_ct_ready_o,
    input  dpk_strm_t                    keccak_cmp_strm0_i,
    input  dpk_strm_t                    keccak_cmp_strm1_i,
    output logic                         cmp_keccak_ready_o,
    output dpk_strm_t                    cmp_wr_strm0_o,
    output dpk_strm_t                    cmp_wr_strm1_o,
    input  logic                         wr_cmp_ready_i,
    input  dpk_strm_t                    scratch_cmp_strm0_i,
    input  dpk_strm_t                    scratch_cmp_strm1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         cmp_scratch_ready_o,
    input  logic         [     CtxW-1:0] host_cmp_ctx_i,
    output logic                         cmp_seq_key_ok_o,
    output logic                         key_valid_o,
    input  logic                         key_ready_i,
    output logic         [     KeyW-1:0] key_data_o,
    output logic         [     CtxW-1:0] key_ctx_o,
    output logic                         key_share_o,
    // a draw takes the whole field and the bits above the used slices are spare
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [RandSampW-1:0] prng_cmp_rand_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         prng_cmp_valid_i,
    output logic                         cmp_prng_draw_o
);

  if (RandPassW > RandSampW || RandSelW > RandSampW) begin : gen_rand_fit
    $error("randomness slices exceed the sampling field");
  end

  // control
  dpk_cmp_state_e state_q, state_d;
  logic [PhaseW-1:0] phase_q;
  dpk_cmp_pass_e pass_q;
  logic share_q;
  logic run, clear, start, launch;
  logic word_take, drain_adv, init_adv, sel_adv, sel_rot, sel_late;
  logic keccak_take, wr_take, scratch_take, key_give, key_word_last;
  logic key_ok;

  assign run = seq_cmp_en_i && !seq_cmp_clear_i;
  assign clear = seq_cmp_en_i && seq_cmp_clear_i;
  assign start = run && seq_cmp_start_i;
  assign launch = start && ((state_q == StIdle) || (state_q == StDone));

  // every masked step waits for a draw, and a word step also for both streams
  assign word_take = run && (state_q == StWords) && prng_cmp_valid_i && acc_cmp_strm0_i.valid
      && ct_cmp_strm_i.valid;
  assign drain_adv = run && (state_q == StDrain) && prng_cmp_valid_i;
  assign init_adv = run && (state_q == StInit) && prng_cmp_valid_i;
  assign sel_adv = run && (state_q == StSelect) && prng_cmp_valid_i;
  assign sel_rot = sel_adv && (phase_q < PhaseW'(KeyWords));
  assign sel_late = sel_adv && (phase_q != '0);
  assign cmp_prng_draw_o = word_take || drain_adv || init_adv || sel_adv;

  // key words in and out
  assign keccak_take = run && ((state_q == StBarIn) || (state_q == StPrimeIn))
      && keccak_cmp_strm0_i.valid;
  assign cmp_keccak_ready_o = keccak_take;
  assign scratch_take = run && (state_q == StKeyIn) && scratch_cmp_strm0_i.valid;
  assign cmp_scratch_ready_o = scratch_take;
  assign wr_take = run && (state_q == StWrite) && key_ok && wr_cmp_ready_i;
  assign key_give = key_valid_o && key_ready_i;
  assign key_word_last = (phase_q == PhaseW'(KeyWords - 1));

  assign cmp_seq_done_o = seq_cmp_en_i && (state_q == StDone);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle, StDone: begin
        if (start) begin
          unique case (seq_cmp_cmd_i.mode)
            CmpInit:     state_d = StInit;
            CmpWords:    state_d = StWords;
            CmpKeyBar:   state_d = StBarIn;
            CmpKeyPrime: state_d = StPrimeIn;
            CmpSelect:   state_d = StSelect;
            CmpKeyWrite: state_d = StWrite;
            CmpKeyOut:   state_d = StKeyOut0;
            CmpKeyLoad:  state_d = StKeyIn;
          endcase
        end
      end
      StInit:    if (init_adv) state_d = StDone;
      StWords:   if (word_take && ct_cmp_strm_i.last) state_d = StDrain;
      StDrain: begin
        if (drain_adv && (phase_q == PhaseW'(DrainCycles - 1))) state_d = StDone;
      end
      StBarIn, StPrimeIn: begin
        if (keccak_take && key_word_last) state_d = StDone;
      end
      StSelect: begin
        if (sel_adv && (phase_q == PhaseW'(SelDraws - 1))) state_d = StSelEnd;
      end
      StSelEnd:  state_d = StDone;
      StWrite:   if (!key_ok || (wr_take && key_word_last)) state_d = StDone;
      StKeyIn:   if (scratch_take && key_word_last) state_d = StKeyOut0;
      StKeyOut0: begin
        if (!key_ok) state_d = StDone;
        else if (key_give) state_d = StKeyGap;
      end
      StKeyGap:  state_d = StKeyOut1;
      StKeyOut1: if (!key_ok || key_give) state_d = StDone;
      default:   state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= StIdle;
    else if (clear || run) state_q <= clear ? StIdle : state_d;
  end

  // pass and share of the running command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q  <= CmpPassA;
      share_q <= 1'b0;
    end else if (clear || launch) begin
      pass_q  <= clear ? CmpPassA : seq_cmp_cmd_i.pass;
      share_q <= !clear && seq_cmp_cmd_i.share;
    end
  end

  // key words, drain cycles and select draws of the running command
  logic phase_en;

  assign phase_en = clear || launch || drain_adv || sel_adv || keccak_take || wr_take
      || scratch_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= '0;
    else if (phase_en) phase_q <= (clear || launch) ? '0 : phase_q + 1'b1;
  end

  // compare passes, separate hardware that shares only the input streams and the draw bus
  logic init_a, init_b, take_a, take_b, adv_a, adv_b;
  logic res_a0, res_a1, res_b0, res_b1;

  assign init_a = init_adv && (pass_q == CmpPassA);
  assign init_b = init_adv && (pass_q == CmpPassB);
  assign take_a = word_take && (pass_q == CmpPassA);
  assign take_b = word_take && (pass_q == CmpPassB);
  assign adv_a = take_a || (drain_adv && (pass_q == CmpPassA));
  assign adv_b = take_b || (drain_adv && (pass_q == CmpPassB));

  assign cmp_acc_ready_o = take_a || take_b;
  assign cmp_ct_ready_o = take_a || take_b;

  dpk_cmp_pass u_pass_a (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .init_i         (init_a),
      .take_i         (take_a),
      .adv_i          (adv_a),
      .param_l_i      (seq_all_param_i.l),
      .param_n_i      (seq_all_param_i.n),
      .param_l_words_i(seq_all_param_i.l_words),
      .param_m_i      (seq_all_param_i.m),
      .acc_data0_i    (acc_cmp_strm0_i.data),
      .acc_data1_i    (acc_cmp_strm1_i.data),
      .ct_data_i      (ct_cmp_strm_i.data),
      .ct_strb_i      (ct_cmp_strm_i.strb),
      .rand_i         (prng_cmp_rand_i[RandPassW-1:0]),
      .res0_o         (res_a0),
      .res1_o         (res_a1)
  );

  dpk_cmp_pass u_pass_b (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .init_i         (init_b),
      .take_i         (take_b),
      .adv_i          (adv_b),
      .param_l_i      (seq_all_param_i.l),
      .param_n_i      (seq_all_param_i.n),
      .param_l_words_i(seq_all_param_i.l_words),
      .param_m_i      (seq_all_param_i.m),
      .acc_data0_i    (acc_cmp_strm0_i.data),
      .acc_data1_i    (acc_cmp_strm1_i.data),
      .ct_data_i      (ct_cmp_strm_i.data),
      .ct_strb_i      (ct_cmp_strm_i.strb),
      .rand_i         (prng_cmp_rand_i[RandPassW-1:0]),
      .res0_o         (res_b0),
      .res1_o         (res_b1)
  );

  // K_bar and K', one load each per job; the select rotates both a word per draw, back in place
  // after the last key word
  logic [KeyWords-1:0][WordW-1:0] bar0_q, bar1_q, prime0_q, prime1_q;
  logic [LoadsW-1:0] bar_loads_q, prime_loads_q;
  logic bar_load, prime_load, bar_en, prime_en;

  assign bar_load = keccak_take && (state_q == StBarIn) && (bar_loads_q == '0);
  assign prime_load = keccak_take && (state_q == StPrimeIn) && (prime_loads_q == '0);
  assign bar_en = clear || bar_load || sel_rot;
  assign prime_en = clear || prime_load || sel_rot;

  // the top word takes the squeezed word in a load and the bottom word in a rotation
  logic [WordW-1:0] bar_in0, bar_in1, prime_in0, prime_in1;

  assign bar_in0   = bar_load ? keccak_cmp_strm0_i.data : bar0_q[0];
  assign bar_in1   = bar_load ? keccak_cmp_strm1_i.data : bar1_q[0];
  assign prime_in0 = prime_load ? keccak_cmp_strm0_i.data : prime0_q[0];
  assign prime_in1 = prime_load ? keccak_cmp_strm1_i.data : prime1_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar0_q <= '0;
      bar1_q <= '0;
    end else if (bar_en) begin
      bar0_q <= clear ? '0 : {bar_in0, bar0_q[KeyWords-1:1]};
      bar1_q <= clear ? '0 : {bar_in1, bar1_q[KeyWords-1:1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime0_q <= '0;
      prime1_q <= '0;
    end else if (prime_en) begin
      prime0_q <= clear ? '0 : {prime_in0, prime0_q[KeyWords-1:1]};
      prime1_q <= clear ? '0 : {prime_in1, prime1_q[KeyWords-1:1]};
    end
  end

  // load counts saturate, so any second load leaves them off one
  logic bar_count, prime_count;

  assign bar_count   = keccak_take && (state_q == StBarIn) && key_word_last;
  assign prime_count = keccak_take && (state_q == StPrimeIn) && key_word_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bar_loads_q <= '0;
    else if (clear || bar_count) begin
      bar_loads_q <= clear ? '0 : bar_loads_q + LoadsW'(bar_loads_q != '1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prime_loads_q <= '0;
    else if (clear || prime_count) begin
      prime_loads_q <= clear ? '0 : prime_loads_q + LoadsW'(prime_loads_q != '1);
    end
  end

  // pass results; a load count other than one turns the mask term fully on
  logic either0, either1, loads_bad;

  assign loads_bad = (bar_loads_q != LoadsW'(1)) || (prime_loads_q != LoadsW'(1));
  assign either0   = (res_a0 ^ res_b0) || loads_bad;
  assign either1   = (res_a1 ^ res_b1) && !loads_bad;

  // select, K = K_bar ^ (e_B & (e_A & D)) ^ ((e_A ^ e_B) & R), one key word per draw
  logic [WordW-1:0] diff_and0, diff_and1, both_and0, both_and1, mask_and0, mask_and1;
  logic diff_en, late_en;

  assign diff_en = sel_rot;
  assign late_en = sel_late;

  dpk_hpc3_and #(
      .Width(WordW)
  ) u_sel_diff (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (diff_en),
      .clear_i(clear),
      .a0_i   ({WordW{res_a0}}),
      .a1_i   ({WordW{res_a1}}),
      .b0_i   (bar0_q[0] ^ prime0_q[0]),
      .b1_i   (bar1_q[0] ^ prime1_q[0]),
      .rand_i (prng_cmp_rand_i[RandDiffLsb+:RandDiffW]),
      .q0_o   (diff_and0),
      .q1_o   (diff_and1)
  );

  dpk_hpc3_and #(
      .Width(WordW)
  ) u_sel_both (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (late_en),
      .clear_i(clear),
      .a0_i   ({WordW{res_b0}}),
      .a1_i   ({WordW{res_b1}}),
      .b0_i   (diff_and0),
      .b1_i   (diff_and1),
      .rand_i (prng_cmp_rand_i[RandBothLsb+:RandBothW]),
      .q0_o   (both_and0),
      .q1_o   (both_and1)
  );

  // R enters as a sharing with share 1 zero
  dpk_hpc3_and #(
      .Width(WordW)
  ) u_sel_mask (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (late_en),
      .clear_i(clear),
      .a0_i   ({WordW{either0}}),
      .a1_i   ({WordW{either1}}),
      .b0_i   (prng_cmp_rand_i[RandKeyLsb+:RandKeyW]),
      .b1_i   ('0),
      .rand_i (prng_cmp_rand_i[RandMaskLsb+:RandMaskW]),
      .q0_o   (mask_and0),
      .q1_o   (mask_and1)
  );

  // K_bar word of the late gadgets' key word, which is the top word of K_bar before each late draw
  logic [WordW-1:0] base0_q, base1_q;
  logic sel_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base0_q <= '0;
      base1_q <= '0;
    end else if (clear || sel_late) begin
      base0_q <= clear ? '0 : bar0_q[KeyWords-1];
      base1_q <= clear ? '0 : bar1_q[KeyWords-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sel_write_q <= 1'b0;
    else if (clear || run) sel_write_q <= !clear && sel_late;
  end

  // output register, filled by the select or the scratch, and rotated by a key write
  logic [KeyWords-1:0][WordW-1:0] out0_q, out1_q;
  logic [WordW-1:0] sel_word0, sel_word1, in_word0, in_word1;
  logic out_write, out0_en, out1_en;

  assign out_write = run && sel_write_q;
  assign sel_word0 = base0_q ^ both_and0 ^ mask_and0;
  assign sel_word1 = base1_q ^ both_and1 ^ mask_and1;
  assign in_word0  = out_write ? sel_word0 : scratch_take ? scratch_cmp_strm0_i.data : out0_q[0];
  assign in_word1  = out_write ? sel_word1 : scratch_take ? scratch_cmp_strm1_i.data : out1_q[0];
  assign out0_en   = clear || out_write || scratch_take || (wr_take && !share_q);
  assign out1_en   = clear || out_write || scratch_take || (wr_take && share_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out0_q <= '0;
    else if (out0_en) out0_q <= clear ? '0 : {in_word0, out0_q[KeyWords-1:1]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out1_q <= '0;
    else if (out1_en) out1_q <= clear ? '0 : {in_word1, out1_q[KeyWords-1:1]};
  end

  // Word loads of the output register are counted, and the key leaves only after exactly one
  // complete select or scratch load. A skipped, cut-short or repeated select would otherwise hand
  // out the cleared zeros or a stale key. The count never depends on the pass results.
  logic [OutLoadsW-1:0] out_loads_q;
  logic out_load;

  assign out_load = out_write || scratch_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_loads_q <= '0;
    else if (clear || out_load) begin
      out_loads_q <= clear ? '0 : out_loads_q + OutLoadsW'(out_loads_q != '1);
    end
  end

  assign key_ok = (out_loads_q == OutLoadsW'(KeyWords));
  assign cmp_seq_key_ok_o = key_ok;

  // key write, word 0 of the rotating share; the stream offers only while enabled
  always_comb begin
    cmp_wr_strm0_o = '0;
    cmp_wr_strm1_o = '0;
    if (run && (state_q == StWrite) && key_ok && !share_q) begin
      cmp_wr_strm0_o = '{valid: 1'b1, last: key_word_last, strb: '1, data: out0_q[0]};
    end
    if (run && (state_q == StWrite) && key_ok && share_q) begin
      cmp_wr_strm1_o = '{valid: 1'b1, last: key_word_last, strb: '1, data: out1_q[0]};
    end
  end

  // key port: each share is gated by its own flop, share 1 opens one cycle after share 0 was taken
  // and closed, so the merge onto the bus never sees both shares
  logic [CtxW-1:0] key_ctx_q;
  logic show0_q, show1_q, show0_set, show_en, refuse;

  assign show0_set = (launch && (seq_cmp_cmd_i.mode == CmpKeyOut))
      || (scratch_take && key_word_last);
  assign show_en = clear || run;
  assign refuse = ((state_q == StKeyOut0) || (state_q == StKeyOut1)) && !key_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      show0_q   <= 1'b0;
      show1_q   <= 1'b0;
      key_ctx_q <= '0;
    end else if (show_en) begin
      show0_q <= !clear && !refuse && (show0_set || (show0_q && !key_give));
      show1_q <= !clear && !refuse && ((state_q == StKeyGap) || (show1_q && !key_give));
      key_ctx_q <= (clear || key_give || refuse) ? '0
          : (show0_set || (state_q == StKeyGap)) ? host_cmp_ctx_i : key_ctx_q;
    end
  end

  assign key_valid_o = run && key_ok && (show0_q || show1_q);
  assign key_share_o = run && key_ok && show1_q;
  assign key_ctx_o = (run && key_ok) ? key_ctx_q : '0;
  assign key_data_o  = ({KeyW{run && key_ok && show0_q}} & out0_q)
      | ({KeyW{run && key_ok && show1_q}} & out1_q);

endmodule
