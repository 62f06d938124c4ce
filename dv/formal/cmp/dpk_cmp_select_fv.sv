module dpk_cmp_select_fv
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input logic                          clk_i,
    input logic                          en_in,
    input logic                          clear_in,
    input logic                          start_in,
    input dpk_cmp_cmd_t                  cmd_in,
    input logic         [        NW-1:0] l_in,
    input logic         [        NW-1:0] n_in,
    input logic         [WordCountW-1:0] l_words_in,
    input logic         [WordCountW-1:0] m_in,
    input dpk_strm_t                     acc_strm0_in,
    input dpk_strm_t                     acc_strm1_in,
    input dpk_strm_t                     ct_strm_in,
    input dpk_strm_t                     keccak_strm0_in,
    input dpk_strm_t                     keccak_strm1_in,
    input logic                          wr_ready_in,
    input dpk_strm_t                     scratch_strm0_in,
    input dpk_strm_t                     scratch_strm1_in,
    input logic         [      CtxW-1:0] ctx_in,
    input logic                          key_ready_in,
    input logic         [ RandSampW-1:0] rand_in,
    input logic                          rand_valid_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  dpk_param_t param;
  dpk_strm_t wr_strm0, wr_strm1;
  logic done, acc_ready, ct_ready, keccak_ready, scratch_ready, draw;
  logic key_ok, key_valid, key_share;
  logic [KeyW-1:0] key_data;
  logic [CtxW-1:0] key_ctx;

  always_comb begin
    param = '0;
    param.l = l_in;
    param.n = n_in;
    param.l_words = l_words_in;
    param.m = m_in;
  end

  dpk_cmp u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_cmp_en_i       (en_in),
      .seq_cmp_clear_i    (clear_in),
      .seq_cmp_start_i    (start_in),
      .seq_cmp_cmd_i      (cmd_in),
      .seq_all_param_i    (param),
      .cmp_seq_done_o     (done),
      .acc_cmp_strm0_i    (acc_strm0_in),
      .acc_cmp_strm1_i    (acc_strm1_in),
      .cmp_acc_ready_o    (acc_ready),
      .ct_cmp_strm_i      (ct_strm_in),
      .cmp_ct_ready_o     (ct_ready),
      .keccak_cmp_strm0_i (keccak_strm0_in),
      .keccak_cmp_strm1_i (keccak_strm1_in),
      .cmp_keccak_ready_o (keccak_ready),
      .cmp_wr_strm0_o     (wr_strm0),
      .cmp_wr_strm1_o     (wr_strm1),
      .wr_cmp_ready_i     (wr_ready_in),
      .scratch_cmp_strm0_i(scratch_strm0_in),
      .scratch_cmp_strm1_i(scratch_strm1_in),
      .cmp_scratch_ready_o(scratch_ready),
      .host_cmp_ctx_i     (ctx_in),
      .cmp_seq_key_ok_o   (key_ok),
      .key_valid_o        (key_valid),
      .key_ready_i        (key_ready_in),
      .key_data_o         (key_data),
      .key_ctx_o          (key_ctx),
      .key_share_o        (key_share),
      .prng_cmp_rand_i    (rand_in),
      .prng_cmp_valid_i   (rand_valid_in),
      .cmp_prng_draw_o    (draw)
  );

  // the command in flight, from its start to its first done
  logic clear, start, finish, busy_q, first_q;
  dpk_cmp_mode_e mode_q;
  dpk_cmp_pass_e pass_q;

  assign clear  = en_in && clear_in;
  assign start  = en_in && !clear_in && start_in;
  assign finish = busy_q && done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      mode_q  <= CmpInit;
      pass_q  <= CmpPassA;
      first_q <= 1'b1;
    end else begin
      first_q <= 1'b0;
      if (clear) begin
        busy_q <= 1'b0;
      end else if (start) begin
        busy_q <= 1'b1;
        mode_q <= cmd_in.mode;
        pass_q <= cmd_in.pass;
      end else if (finish) begin
        busy_q <= 1'b0;
      end
    end
  end

  // the job starts with a clear, as the sequencer gives it, and a command starts only once the
  // one before is done
  always @(*) begin
    if (rst_ni) begin
      if (first_q) assume (clear);
      if (start) assume (!busy_q || done);
    end
  end

  // What each pass saw since its init: every strobed byte equal so far, the words and strobed
  // bytes taken, and the counts that the parameters give at the init's draw. A clear leaves both
  // passes "not equal". The counts saturate, so a long stream never wraps back to the expected
  // count, which is always below the largest value.
  logic [1:0] equal_q;
  logic [1:0][PassWordsW-1:0] words_q, words_exp_q;
  logic [1:0][PassBytesW-1:0] bytes_q, bytes_exp_q;
  logic [PassWordsW-1:0] words_exp;
  logic [PassBytesW-1:0] bytes_exp;
  logic [3:0] strobed;
  logic [7:0] byte_sent;
  logic word_equal, take, init;

  assign take = acc_ready;
  assign init = busy_q && mode_q == CmpInit && draw;
  assign words_exp = PassWordsW'(32'(l_words_in) + 32'(m_in));
  assign bytes_exp = PassBytesW'(((32'(l_in) + 32'd7) >> 3) + ((32'(n_in) + 32'd7) >> 3));

  always_comb begin
    word_equal = 1'b1;
    strobed = '0;
    byte_sent = '0;
    for (int b = 0; b < int'(StrbW); b++) begin
      if (ct_strm_in.strb[b]) begin
        strobed   = strobed + 1'b1;
        byte_sent = acc_strm0_in.data[8*b+:8] ^ acc_strm1_in.data[8*b+:8];
        if (byte_sent != ct_strm_in.data[8*b+:8]) word_equal = 1'b0;
      end
    end
  end

  function automatic logic [PassBytesW-1:0] bytes_add(input logic [PassBytesW-1:0] count,
                                                      input logic [3:0] more);
    logic [PassBytesW:0] sum;
    sum = {1'b0, count} + (PassBytesW + 1)'(more);
    return sum[PassBytesW] ? '1 : sum[PassBytesW-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      equal_q     <= '0;
      words_q     <= '0;
      bytes_q     <= '0;
      words_exp_q <= '0;
      bytes_exp_q <= '0;
    end else if (clear) begin
      equal_q     <= '0;
      words_q     <= '0;
      bytes_q     <= '0;
      words_exp_q <= '0;
      bytes_exp_q <= '0;
    end else if (init) begin
      equal_q[pass_q]     <= 1'b1;
      words_q[pass_q]     <= '0;
      bytes_q[pass_q]     <= '0;
      words_exp_q[pass_q] <= words_exp;
      bytes_exp_q[pass_q] <= bytes_exp;
    end else if (take) begin
      equal_q[pass_q] <= equal_q[pass_q] && word_equal;
      if (words_q[pass_q] != '1) words_q[pass_q] <= words_q[pass_q] + 1'b1;
      bytes_q[pass_q] <= bytes_add(bytes_q[pass_q], strobed);
    end
  end

  // K_bar and K' as the first load of each gave them, and the loads finished, a load counting
  // once its fourth word is taken
  logic [KeyW-1:0] bar_q, prime_q;
  logic [1:0] bar_loads_q, prime_loads_q;
  logic [2:0] key_taken_q;
  logic bar_step, prime_step, key_last;

  assign bar_step   = busy_q && mode_q == CmpKeyBar;
  assign prime_step = busy_q && mode_q == CmpKeyPrime;
  assign key_last   = keccak_ready && key_taken_q == 3'(KeyWords - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_q         <= '0;
      prime_q       <= '0;
      bar_loads_q   <= '0;
      prime_loads_q <= '0;
      key_taken_q   <= '0;
    end else if (clear) begin
      bar_q         <= '0;
      prime_q       <= '0;
      bar_loads_q   <= '0;
      prime_loads_q <= '0;
      key_taken_q   <= '0;
    end else begin
      if (keccak_ready) begin
        key_taken_q <= key_taken_q + 1'b1;
        if (bar_step && bar_loads_q == '0) begin
          bar_q[WordW*key_taken_q[1:0]+:WordW] <= keccak_strm0_in.data ^ keccak_strm1_in.data;
        end
        if (prime_step && prime_loads_q == '0) begin
          prime_q[WordW*key_taken_q[1:0]+:WordW] <= keccak_strm0_in.data ^ keccak_strm1_in.data;
        end
      end
      if (key_last && bar_step && bar_loads_q != 2'd2) bar_loads_q <= bar_loads_q + 1'b1;
      if (key_last && prime_step && prime_loads_q != 2'd2) prime_loads_q <= prime_loads_q + 1'b1;
      if (start) key_taken_q <= '0;
    end
  end

  // R, the key-word slice of the select's draws after the first, and the output register's
  // shares at the select's start
  logic [KeyW-1:0] r_q, out_start_q, key_out;
  logic [2:0] sel_draws_q;
  logic [1:0] r_word;
  logic sel_step;

  assign sel_step = busy_q && mode_q == CmpSelect;
  assign r_word   = sel_draws_q[1:0] - 2'd1;
  assign key_out  = u_dut.out0_q ^ u_dut.out1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q         <= '0;
      sel_draws_q <= '0;
      out_start_q <= '0;
    end else if (clear || start) begin
      r_q         <= '0;
      sel_draws_q <= '0;
      out_start_q <= key_out;
    end else if (sel_step && draw) begin
      sel_draws_q <= sel_draws_q + 1'b1;
      if (sel_draws_q != '0) r_q[WordW*r_word+:WordW] <= rand_in[RandKeyLsb+:WordW];
    end
  end

  // Word loads of the output register from the ports alone: a select draw after the first loads a
  // word at the next enabled cycle, and a scratch word loads at once. No pass result enters.
  localparam int unsigned LoadsMax = 2 ** OutLoadsW - 1;

  logic [OutLoadsW-1:0] loads_q, loads_start_q;
  logic load_owed_q, run, late_draw, load;

  assign run = en_in && !clear_in;
  assign late_draw = sel_step && draw && sel_draws_q != '0;
  assign load = (run && load_owed_q) || scratch_ready;

  function automatic logic [OutLoadsW-1:0] loads_add(input logic [OutLoadsW-1:0] count,
                                                     input int unsigned more);
    return (int'(count) + more > LoadsMax) ? '1 : OutLoadsW'(int'(count) + more);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_q       <= '0;
      loads_start_q <= '0;
      load_owed_q   <= 1'b0;
    end else if (clear) begin
      loads_q       <= '0;
      loads_start_q <= '0;
      load_owed_q   <= 1'b0;
    end else begin
      if (run) load_owed_q <= late_draw;
      if (load) loads_q <= loads_add(loads_q, 1);
      if (start) loads_start_q <= loads_q;
    end
  end

  // the results the select must read, and the key it must give
  logic equal_a, equal_b, loads_once, key_prime, key_bar, key_mixed, either;
  logic [KeyW-1:0] key_expect;

  assign equal_a = equal_q[CmpPassA] && words_q[CmpPassA] == words_exp_q[CmpPassA]
      && bytes_q[CmpPassA] == bytes_exp_q[CmpPassA];
  assign equal_b = equal_q[CmpPassB] && words_q[CmpPassB] == words_exp_q[CmpPassB]
      && bytes_q[CmpPassB] == bytes_exp_q[CmpPassB];
  assign loads_once = bar_loads_q == 2'd1 && prime_loads_q == 2'd1;
  assign key_prime = equal_a && equal_b && loads_once;
  assign key_bar = !equal_a && !equal_b && loads_once;
  assign key_mixed = (equal_a != equal_b) && loads_once;
  assign either = (equal_a != equal_b) || !loads_once;
  assign key_expect = bar_q ^ ((equal_a && equal_b) ? (bar_q ^ prime_q) : '0) ^ (either ? r_q : '0);

  always @(*) begin
    if (rst_ni && finish && mode_q == CmpSelect) begin
      // both passes equal with the right counts and one load each give K'
      if (key_prime) assert (key_out == prime_q);

      // both passes unequal or miscounted, with one load each, give K_bar
      if (key_bar) assert (key_out == bar_q);

      // one pass equal gives K_bar hidden by R, and a load count other than one adds R as well
      if (key_mixed) assert (key_out == (bar_q ^ r_q));
      if (!loads_once) assert (key_out == key_expect);
      assert (sel_draws_q == 3'(SelDraws));
    end

    // a key load step takes exactly the words of a key
    if (rst_ni && finish && (mode_q == CmpKeyBar || mode_q == CmpKeyPrime)) begin
      assert (key_taken_q == 3'(KeyWords));
    end
  end

  always @(*) begin
    if (rst_ni) begin
      // the unit counts exactly the loads of the ports' model, and allows the key at four
      assert (u_dut.out_loads_q == loads_q);
      assert (key_ok == (loads_q == OutLoadsW'(KeyWords)));

      // a complete select adds four loads, so from a cleared unit it allows the key
      if (finish && mode_q == CmpSelect) begin
        assert (loads_q == loads_add(loads_start_q, KeyWords));
        if (loads_start_q == '0) assert (key_ok);
      end

      // a key word on the write stream or a key beat only at a count of four
      if (wr_strm0.valid || wr_strm1.valid || key_valid) begin
        assert (u_dut.out_loads_q == OutLoadsW'(KeyWords));
      end
    end
  end

  // Step-by-step form, which makes the rule inductive. Each pass's accumulator holds "equal so
  // far" over the words that have left its tree, and each word in the tree is equal exactly when
  // every bit of its stage's two shares differs. K_bar and K' are rotated a word per load or per
  // select draw, the select's gadgets hold the key word before the current one, and the output
  // register fills from the top.
  function automatic logic [KeyW-1:0] rotate(input logic [KeyW-1:0] key, input logic [1:0] turn);
    logic [KeyW-1:0] turned;
    logic [1:0] place;
    for (int i = 0; i < int'(KeyWords); i++) begin
      place = 2'(i) + turn;
      turned[WordW*place+:WordW] = key[WordW*i+:WordW];
    end
    return turned;
  endfunction

  function automatic int unsigned ones(input logic [DrainCycles-1:0] bits);
    int unsigned count;
    count = 0;
    for (int i = 0; i < int'(DrainCycles); i++) count += 32'(bits[i]);
    return count;
  endfunction

  function automatic logic [3:0] strb_ones(input logic [StrbW-1:0] bits);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < int'(StrbW); i++) count += 4'(bits[i]);
    return count;
  endfunction

  function automatic logic [WordW-1:0] word_of(input logic [KeyW-1:0] key, input int index);
    return key[WordW*index+:WordW];
  endfunction

  logic [1:0][DrainCycles-1:0] stage_equal, valid;
  logic [1:0] acc_equal, res_equal;
  logic [1:0][PassWordsW-1:0] unit_words, unit_words_exp;
  logic [1:0][PassBytesW-1:0] unit_bytes, unit_bytes_exp;
  logic [1:0][StrbW-1:0] unit_strb;

  for (genvar k = 0; k < int'(DrainCycles); k++) begin : gen_stage
    localparam logic [WordW-1:0] Used = (k == 0) ? '1 : ((WordW'(1) << (WordW >> k)) - 1);
    assign stage_equal[0][k] = &((u_dut.u_pass_a.u_zero.level0[k] ^ u_dut.u_pass_a.u_zero.level1[k])
                                 | ~Used);
    assign stage_equal[1][k] = &((u_dut.u_pass_b.u_zero.level0[k] ^ u_dut.u_pass_b.u_zero.level1[k])
                                 | ~Used);
  end

  assign valid = {u_dut.u_pass_b.valid_q, u_dut.u_pass_a.valid_q};
  assign acc_equal = {
    u_dut.u_pass_b.acc0 ^ u_dut.u_pass_b.acc1, u_dut.u_pass_a.acc0 ^ u_dut.u_pass_a.acc1
  };
  assign res_equal = {u_dut.res_b0 ^ u_dut.res_b1, u_dut.res_a0 ^ u_dut.res_a1};
  assign unit_words = {u_dut.u_pass_b.words_q, u_dut.u_pass_a.words_q};
  assign unit_bytes = {u_dut.u_pass_b.bytes_q, u_dut.u_pass_a.bytes_q};
  assign unit_words_exp = {u_dut.u_pass_b.words_exp_q, u_dut.u_pass_a.words_exp_q};
  assign unit_bytes_exp = {u_dut.u_pass_b.bytes_exp_q, u_dut.u_pass_a.bytes_exp_q};
  assign unit_strb = {u_dut.u_pass_b.strb_q, u_dut.u_pass_a.strb_q};

  logic [1:0] bar_turn, prime_turn;
  logic [2:0] written;
  logic [KeyW-1:0] diff_expect, sel_word, out_expect;
  logic [3:0] phase;
  dpk_cmp_state_e state;

  assign state = u_dut.state_q;
  assign phase = 4'(u_dut.phase_q);
  assign bar_turn = (state == StSelect || state == StBarIn && bar_loads_q == '0)
      ? 2'(KeyWords - phase) : '0;
  assign prime_turn = (state == StSelect || state == StPrimeIn && prime_loads_q == '0)
      ? 2'(KeyWords - phase) : '0;
  assign diff_expect = bar_q ^ prime_q;

  // words the select has written into the output register, the last one may still be on its way
  always_comb begin
    written = '0;
    if (state == StSelect && phase >= 4'd2) written = 3'(phase - 4'd1) - 3'(u_dut.sel_write_q);
    if (state == StSelEnd) written = 3'(KeyWords - 1);
    for (int i = 0; i < int'(KeyWords); i++) begin
      sel_word[WordW*i+:WordW] = word_of(key_expect, i);
    end
    for (int i = 0; i < int'(KeyWords); i++) begin
      if (i < int'(KeyWords) - int'(written)) begin
        out_expect[WordW*i+:WordW] = word_of(out_start_q, i + int'(written));
      end else begin
        out_expect[WordW*i+:WordW] = word_of(sel_word, i - int'(KeyWords) + int'(written));
      end
    end
  end

  always @(*) begin
    if (rst_ni) begin
      // the command and its state
      if (!busy_q) assert (state == StIdle || state == StDone);
      if (busy_q) begin
        assert (state != StIdle && u_dut.pass_q == pass_q);
        case (mode_q)
          CmpInit: assert (state == StInit || state == StDone);
          CmpWords: assert (state == StWords || state == StDrain || state == StDone);
          CmpKeyBar: assert (state == StBarIn || state == StDone);
          CmpKeyPrime: assert (state == StPrimeIn || state == StDone);
          CmpSelect: assert (state == StSelect || state == StSelEnd || state == StDone);
          CmpKeyWrite: assert (state == StWrite || state == StDone);
          CmpKeyOut:
          assert (state == StKeyOut0 || state == StKeyGap || state == StKeyOut1 || state == StDone);
          default:
          assert (state == StKeyIn || state == StKeyOut0 || state == StKeyGap
              || state == StKeyOut1 || state == StDone);
        endcase
      end
      if (state == StInit || state == StWords) assert (phase == '0);
      if (state == StBarIn || state == StPrimeIn) begin
        assert (phase == 4'(key_taken_q) && key_taken_q < 3'(KeyWords));
      end
      if (busy_q && state == StDone && (mode_q == CmpKeyBar || mode_q == CmpKeyPrime)) begin
        assert (key_taken_q == 3'(KeyWords));
      end
      if (state == StSelect) assert (phase == 4'(sel_draws_q) && sel_draws_q < 3'(SelDraws));
      if (state == StSelEnd || busy_q && mode_q == CmpSelect && state == StDone) begin
        assert (sel_draws_q == 3'(SelDraws));
      end

      // each pass: its tree holds words only in its own compare step, and its counts and
      // accumulator agree with what it saw
      for (int p = 0; p < 2; p++) begin
        if (valid[p] != '0) begin
          assert (busy_q && mode_q == CmpWords && int'(pass_q) == p);
          assert (state == StWords || state == StDrain);
        end
        if (state == StDrain && int'(pass_q) == p) begin
          assert (phase < 4'(DrainCycles));
          for (int k = 0; k < int'(DrainCycles); k++) begin
            if (4'(k) < phase) assert (!valid[p][k]);
          end
        end
        if (!valid[p][0]) assert (unit_strb[p] == '0);
        assert (words_exp_q[p] != '1 && bytes_exp_q[p] != '1);
        assert (unit_words_exp[p] == words_exp_q[p] && unit_bytes_exp[p] == bytes_exp_q[p]);
        assert (words_q[p] == ((int'(unit_words[p]) + ones(
            valid[p]
        ) > 2 ** PassWordsW - 1) ? '1 : PassWordsW'(int'(unit_words[p]) + ones(
            valid[p]
        ))));
        assert (bytes_q[p] == bytes_add(unit_bytes[p], valid[p][0] ? strb_ones(unit_strb[p]) : '0));
        assert (equal_q[p] == (acc_equal[p] && ((stage_equal[p] | ~valid[p]) == '1)));
      end
      if (!(state == StWords || state == StDrain) || pass_q != CmpPassA) begin
        assert (res_equal[0] == equal_a);
      end
      if (!(state == StWords || state == StDrain) || pass_q != CmpPassB) begin
        assert (res_equal[1] == equal_b);
      end

      // K_bar and K', their load counts and the words loaded so far
      assert (bar_loads_q != 2'd3 && prime_loads_q != 2'd3);
      assert ((bar_loads_q == '0) == (u_dut.bar_loads_q == '0));
      assert ((bar_loads_q == 2'd1) == (u_dut.bar_loads_q == 2'd1));
      assert ((prime_loads_q == '0) == (u_dut.prime_loads_q == '0));
      assert ((prime_loads_q == 2'd1) == (u_dut.prime_loads_q == 2'd1));
      assert ((u_dut.bar0_q ^ u_dut.bar1_q) == rotate(bar_q, bar_turn));
      assert ((u_dut.prime0_q ^ u_dut.prime1_q) == rotate(prime_q, prime_turn));
      for (int i = 0; i < int'(KeyWords); i++) begin
        if (bar_loads_q == '0 && !(state == StBarIn && i < int'(key_taken_q))) begin
          assert (word_of(bar_q, i) == '0);
        end
        if (prime_loads_q == '0 && !(state == StPrimeIn && i < int'(key_taken_q))) begin
          assert (word_of(prime_q, i) == '0);
        end
      end

      // the select's gadgets and the output register
      if (state != StSelect && state != StSelEnd) assert (!u_dut.sel_write_q);
      if (state == StSelect && phase < 4'd2) assert (!u_dut.sel_write_q);
      if (state == StSelEnd) assert (u_dut.sel_write_q);
      if (state == StSelect && phase >= 4'd1) begin
        assert ((u_dut.diff_and0 ^ u_dut.diff_and1) ==
                (equal_a ? word_of(diff_expect, int'(phase) - 1) : '0));
      end
      if (state == StSelect && phase >= 4'd2 || state == StSelEnd) begin
        assert ((u_dut.both_and0 ^ u_dut.both_and1) == ((equal_a && equal_b) ? word_of(
            diff_expect, int'(sel_draws_q) - 2
        ) : '0));
        assert ((u_dut.mask_and0 ^ u_dut.mask_and1) == (either ? word_of(
            r_q, int'(sel_draws_q) - 2
        ) : '0));
        assert ((u_dut.base0_q ^ u_dut.base1_q) == word_of(bar_q, int'(sel_draws_q) - 2));
      end
      if (state == StSelect || state == StSelEnd) assert (key_out == out_expect);
      if (busy_q && mode_q == CmpSelect && state == StDone) assert (key_out == key_expect);

      // the load count follows the select's words
      assert (load_owed_q == u_dut.sel_write_q);
      if (state == StSelect || state == StSelEnd) begin
        assert (busy_q && mode_q == CmpSelect);
        assert (loads_q == loads_add(loads_start_q, 32'(written)));
      end
      if (busy_q && mode_q == CmpSelect && state == StDone) begin
        assert (loads_q == loads_add(loads_start_q, KeyWords));
      end
    end
  end

  // each result is reached after words in both passes, where the compare results need them
  always @(*) begin
    if (rst_ni && finish && mode_q == CmpSelect) begin
      cover (key_prime && bar_q != prime_q && words_q[0] != '0 && words_q[1] != '0);
      cover (key_bar && words_q[0] != '0 && words_q[1] != '0 && bar_q != prime_q);
      cover (key_mixed && r_q != '0);
      cover (!loads_once && bar_loads_q == 2'd2);
    end
    if (rst_ni) begin
      cover (wr_strm1.valid && busy_q && mode_q == CmpKeyWrite);
      cover (finish && mode_q == CmpKeyWrite && !key_ok);
      cover (finish && mode_q == CmpSelect && loads_start_q == OutLoadsW'(KeyWords));
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{ct_ready, key_share, key_data, key_ctx};

endmodule
