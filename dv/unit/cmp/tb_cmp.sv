module tb_cmp;

  import dpk_pkg::*;

  localparam int unsigned MaxVecWords = 300;
  localparam int unsigned Timeout = 20000;
  localparam int unsigned KeyWords = KeyW / WordW;
  localparam int unsigned SelDrawsMax = 16;

  // R word w of the select is in draw w + 1, at this bit of the sampling field
  localparam int unsigned RandRLsb = dpk_cmp_pkg::RandKeyLsb;

  logic clk, rst_n;
  logic en, en_on, en_drop, clear, start, done;
  dpk_cmp_cmd_t cmd;
  dpk_param_t   param;
  dpk_strm_t acc_strm0, acc_strm1, ct_strm, kc_strm0, kc_strm1, scr_strm0, scr_strm1;
  dpk_strm_t wr_strm0, wr_strm1;
  logic acc_ready, ct_ready, kc_ready, scr_ready, wr_ready;
  logic [CtxW-1:0] ctx;
  logic key_ok, key_valid, key_ready, key_share;
  logic [KeyW-1:0] key_data;
  logic [CtxW-1:0] key_ctx;
  logic [RandSampW-1:0] prng_rand;
  logic prng_valid, prng_draw;

  dpk_cmp dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .seq_cmp_en_i       (en),
      .seq_cmp_clear_i    (clear),
      .seq_cmp_start_i    (start),
      .seq_cmp_cmd_i      (cmd),
      .seq_all_param_i    (param),
      .cmp_seq_done_o     (done),
      .acc_cmp_strm0_i    (acc_strm0),
      .acc_cmp_strm1_i    (acc_strm1),
      .cmp_acc_ready_o    (acc_ready),
      .ct_cmp_strm_i      (ct_strm),
      .cmp_ct_ready_o     (ct_ready),
      .keccak_cmp_strm0_i (kc_strm0),
      .keccak_cmp_strm1_i (kc_strm1),
      .cmp_keccak_ready_o (kc_ready),
      .cmp_wr_strm0_o     (wr_strm0),
      .cmp_wr_strm1_o     (wr_strm1),
      .wr_cmp_ready_i     (wr_ready),
      .scratch_cmp_strm0_i(scr_strm0),
      .scratch_cmp_strm1_i(scr_strm1),
      .cmp_scratch_ready_o(scr_ready),
      .host_cmp_ctx_i     (ctx),
      .cmp_seq_key_ok_o   (key_ok),
      .key_valid_o        (key_valid),
      .key_ready_i        (key_ready),
      .key_data_o         (key_data),
      .key_ctx_o          (key_ctx),
      .key_share_o        (key_share),
      .prng_cmp_rand_i    (prng_rand),
      .prng_cmp_valid_i   (prng_valid),
      .cmp_prng_draw_o    (prng_draw)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus of the running command
  int unsigned gaps;
  logic [WordW-1:0] cw0[MaxVecWords+1];
  logic [WordW-1:0] cw1[MaxVecWords+1];
  logic [WordW-1:0] rw[MaxVecWords+1];
  logic [StrbW-1:0] rs[MaxVecWords+1];
  logic rl[MaxVecWords+1];
  logic [WordW-1:0] kw0[KeyWords];
  logic [WordW-1:0] kw1[KeyWords];
  logic [WordW-1:0] sw0[KeyWords];
  logic [WordW-1:0] sw1[KeyWords];
  int n_words, n_kw, n_scr;
  int word_ptr, kw_ptr, scr_ptr;
  logic feed_words, feed_kw, feed_scr, armed_q;
  logic stall_acc, stall_ct, stall_kc, stall_scr, stall_wr, stall_key;

  // computed and received words, each stream with its own gaps; framing as the ciphertext's
  always_comb begin
    acc_strm0 = '0;
    acc_strm1 = '0;
    ct_strm   = '0;
    if (feed_words && armed_q && word_ptr < n_words && !stall_acc) begin
      acc_strm0 = '{valid: 1'b1, last: rl[word_ptr], strb: rs[word_ptr], data: cw0[word_ptr]};
      acc_strm1 = '{valid: 1'b1, last: rl[word_ptr], strb: rs[word_ptr], data: cw1[word_ptr]};
    end
    if (feed_words && armed_q && word_ptr < n_words && !stall_ct) begin
      ct_strm = '{valid: 1'b1, last: rl[word_ptr], strb: rs[word_ptr], data: rw[word_ptr]};
    end
  end

  always_comb begin
    kc_strm0 = '0;
    kc_strm1 = '0;
    if (feed_kw && armed_q && kw_ptr < n_kw && !stall_kc) begin
      kc_strm0 = '{valid: 1'b1, last: kw_ptr == n_kw - 1, strb: '1, data: kw0[kw_ptr]};
      kc_strm1 = '{valid: 1'b1, last: kw_ptr == n_kw - 1, strb: '1, data: kw1[kw_ptr]};
    end
  end

  always_comb begin
    scr_strm0 = '0;
    scr_strm1 = '0;
    if (feed_scr && armed_q && scr_ptr < n_scr && !stall_scr) begin
      scr_strm0 = '{valid: 1'b1, last: scr_ptr == n_scr - 1, strb: '1, data: sw0[scr_ptr]};
      scr_strm1 = '{valid: 1'b1, last: scr_ptr == n_scr - 1, strb: '1, data: sw1[scr_ptr]};
    end
  end

  // The enable pauses anywhere but in a key port command, which the sequencer holds enabled until
  // done and drops only on a stop, followed by the clear.
  logic key_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) key_cmd_q <= 1'b0;
    else if (en && (clear || start)) begin
      key_cmd_q <= !clear && (cmd.mode == CmpKeyOut || cmd.mode == CmpKeyLoad);
    end else if (done) key_cmd_q <= 1'b0;
  end

  assign en = en_on && !(en_drop && !start && !clear && !key_cmd_q);
  assign wr_ready = !stall_wr;
  assign key_ready = !stall_key;

  // a source keeps its word once offered; gaps only start between words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_acc  <= 1'b0;
      stall_ct   <= 1'b0;
      stall_kc   <= 1'b0;
      stall_scr  <= 1'b0;
      stall_wr   <= 1'b0;
      stall_key  <= 1'b0;
      en_drop    <= 1'b0;
      prng_valid <= 1'b0;
      prng_rand  <= '0;
    end else begin
      if (!acc_strm0.valid || acc_ready) stall_acc <= (gaps != 0) && ($urandom_range(0, 3) == 0);
      if (!ct_strm.valid || ct_ready) stall_ct <= (gaps != 0) && ($urandom_range(0, 3) == 0);
      if (!kc_strm0.valid || kc_ready) stall_kc <= (gaps != 0) && ($urandom_range(0, 2) == 0);
      if (!scr_strm0.valid || scr_ready) stall_scr <= (gaps != 0) && ($urandom_range(0, 2) == 0);
      stall_wr   <= (gaps != 0) && ($urandom_range(0, 2) == 0);
      stall_key  <= (gaps != 0) && ($urandom_range(0, 2) == 0);
      en_drop    <= (gaps != 0) && ($urandom_range(0, 7) == 0);
      prng_valid <= (gaps == 0) || ($urandom_range(0, 4) != 0);
      for (int b = 0; b < int'(RandSampW); b += 32) prng_rand[b+:32] <= $urandom();
    end
  end

  // pointers, taken words, key beats and counters
  logic [WordW-1:0] wr_got0[KeyWords];
  logic [WordW-1:0] wr_got1[KeyWords];
  logic [RandSampW-1:0] sel_rand[SelDrawsMax];
  int wr_count0, wr_count1, wr_last_at, taken_words, draws, sel_draws, beats, gap_cycles, gap_run;
  logic [KeyW-1:0] beat_data[2];
  logic beat_share[2];
  logic [CtxW-1:0] beat_ctx[2];
  logic in_gap, rec_sel;
  int errors = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_ptr    <= 0;
      kw_ptr      <= 0;
      scr_ptr     <= 0;
      taken_words <= 0;
      wr_count0   <= 0;
      wr_count1   <= 0;
      wr_last_at  <= -1;
      draws       <= 0;
      sel_draws   <= 0;
      beats       <= 0;
      in_gap      <= 1'b0;
      gap_run     <= 0;
      armed_q     <= 1'b0;
    end else if (start) begin
      // the streams of a command are offered from its start on
      word_ptr    <= 0;
      kw_ptr      <= 0;
      scr_ptr     <= 0;
      taken_words <= 0;
      wr_count0   <= 0;
      wr_count1   <= 0;
      wr_last_at  <= -1;
      sel_draws   <= 0;
      beats       <= 0;
      in_gap      <= 1'b0;
      gap_cycles  <= -1;
      armed_q     <= 1'b1;
    end else begin
      if (!feed_words && !feed_kw && !feed_scr) armed_q <= 1'b0;
      // the source ends its stream with the word that carries last
      if (acc_ready && acc_strm0.valid) begin
        word_ptr    <= rl[word_ptr] ? n_words : word_ptr + 1;
        taken_words <= taken_words + 1;
      end
      if (kc_ready && kc_strm0.valid) kw_ptr <= kw_ptr + 1;
      if (scr_ready && scr_strm0.valid) scr_ptr <= scr_ptr + 1;
      if (prng_draw) begin
        draws <= draws + 1;
        if (rec_sel && sel_draws < int'(SelDrawsMax)) sel_rand[sel_draws] <= prng_rand;
        sel_draws <= sel_draws + 1;
      end
      if (wr_strm0.valid && wr_ready) begin
        if (wr_count0 < int'(KeyWords)) wr_got0[wr_count0] <= wr_strm0.data;
        if (wr_strm0.last) wr_last_at <= wr_count0;
        wr_count0 <= wr_count0 + 1;
      end
      if (wr_strm1.valid && wr_ready) begin
        if (wr_count1 < int'(KeyWords)) wr_got1[wr_count1] <= wr_strm1.data;
        if (wr_strm1.last) wr_last_at <= wr_count1;
        wr_count1 <= wr_count1 + 1;
      end
      if (key_valid && key_ready) begin
        if (beats < 2) begin
          beat_data[beats]  <= key_data;
          beat_share[beats] <= key_share;
          beat_ctx[beats]   <= key_ctx;
        end
        beats <= beats + 1;
        if (!key_share) begin
          in_gap  <= 1'b1;
          gap_run <= 0;
        end
      end
      // zero cycles between the share 0 transfer and the share 1 beat
      if (in_gap && !key_valid) gap_run <= gap_run + 1;
      if (in_gap && key_valid && key_share) begin
        in_gap <= 1'b0;
        gap_cycles <= gap_run;
      end
    end
  end

  // the port is zero while not valid, also in reset; a key write offers one share at a time
  always @(negedge clk) begin
    if (!key_valid && (key_data != '0 || key_ctx != '0 || key_share)) begin
      $error("key port not zero without valid");
      errors++;
    end
    if ((!wr_strm0.valid && wr_strm0 != '0) || (!wr_strm1.valid && wr_strm1 != '0)
        || (wr_strm0.valid && wr_strm1.valid)) begin
      $error("key write streams: both valid or data without valid");
      errors++;
    end
  end

  // figures, checked to stay the same over every run of a command without gaps
  int cycles_seen[string];
  int draws_seen [string];

  function automatic void figure(input string name, input int cycles, input int drawn);
    if (gaps != 0) return;
    if (cycles_seen.exists(
            name
        ) && (cycles_seen[name] != cycles || draws_seen[name] != drawn)) begin
      $error("%s: %0d cycles %0d draws, %0d and %0d before", name, cycles, drawn,
             cycles_seen[name], draws_seen[name]);
      errors++;
    end
    cycles_seen[name] = cycles;
    draws_seen[name]  = drawn;
  endfunction

  // one command from start to done; returns the cycles and draws taken
  task automatic run_cmd(input dpk_cmp_mode_e mode, input dpk_cmp_pass_e pass, input logic share,
                         output int cycles, output int drawn);
    int t, d0;
    @(negedge clk);
    cmd   = '{mode: mode, pass: pass, share: share};
    start = 1'b1;
    d0    = draws;
    @(negedge clk);
    start = 1'b0;
    t = 1;
    while (!done && t < Timeout) begin
      @(negedge clk);
      t++;
    end
    if (!done) begin
      $error("mode %0d pass %0d: no done after %0d cycles", mode, pass, t);
      errors++;
    end
    cycles = t;
    drawn = draws - d0;
    // the streams of a finished command close before the next one is set up
    feed_words = 1'b0;
    feed_kw = 1'b0;
    feed_scr = 1'b0;
    @(negedge clk);
  endtask

  task automatic clear_unit();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    m_loads = 0;
  endtask

  // the model of the contract: pass results and counts, the key loads and the output register
  logic m_eq[2];
  int m_words[2], m_bytes[2], m_exp_words[2], m_exp_bytes[2];
  logic [KeyW-1:0] m_bar0, m_bar1, m_prime0, m_prime1, m_out;
  int m_bar_loads, m_prime_loads, m_loads;
  logic m_out_exact;
  logic [KeyW-1:0] m_out0, m_out1;

  function automatic void model_clear();
    for (int p = 0; p < 2; p++) begin
      m_eq[p] = 1'b0;
      m_words[p] = 0;
      m_bytes[p] = 0;
      m_exp_words[p] = 0;
      m_exp_bytes[p] = 0;
    end
    m_bar0 = '0;
    m_bar1 = '0;
    m_prime0 = '0;
    m_prime1 = '0;
    m_bar_loads = 0;
    m_prime_loads = 0;
    m_loads = 0;
    m_out = '0;
    m_out_exact = 1'b1;
    m_out0 = '0;
    m_out1 = '0;
  endfunction

  function automatic logic pass_equal(input int p);
    return m_eq[p] && m_words[p] == m_exp_words[p] && m_bytes[p] == m_exp_bytes[p];
  endfunction

  // word loads of the output register, which the unit counts up to its largest value
  localparam int unsigned LoadsMax = 2 ** dpk_cmp_pkg::OutLoadsW - 1;

  function automatic logic key_allowed();
    return m_loads == int'(KeyWords);
  endfunction

  function automatic void check_loads(input string what);
    int seen;
    seen = (m_loads > int'(LoadsMax)) ? int'(LoadsMax) : m_loads;
    if (int'(dut.out_loads_q) != seen || key_ok != key_allowed()) begin
      $error("%s: %0d output loads and key_ok %0b, expected %0d loads", what, dut.out_loads_q,
             key_ok, m_loads);
      errors++;
    end
  endfunction

  function automatic void check_output_zero(input string what);
    if (dut.out0_q != '0 || dut.out1_q != '0) begin
      $error("%s: output register not zero", what);
      errors++;
    end
  endfunction

  // base vectors of a job, v as vector 0 and u as vector 1
  logic [WordW-1:0] b_cw0[2][MaxVecWords];
  logic [WordW-1:0] b_cw1[2][MaxVecWords];
  logic [WordW-1:0] b_rw [2][MaxVecWords];
  logic [StrbW-1:0] b_rs [2][MaxVecWords];
  int b_words[2], b_bytes[2], b_pad[2];

  // words of one compared vector over its packed bytes; bytes past the field carry junk that must
  // not count, and the computed vector has zeros at and above its bit length
  function automatic void make_vector(input int vec, input int bits);
    int bytes, pad_bits, last;
    bytes = (bits + 7) / 8;
    pad_bits = 8 * bytes - bits;
    b_bytes[vec] = bytes;
    b_pad[vec] = pad_bits;
    b_words[vec] = (bytes + 7) / 8;
    last = b_words[vec] - 1;
    for (int w = 0; w < b_words[vec]; w++) begin
      logic [WordW-1:0] value;
      value = {$urandom(), $urandom()};
      b_cw0[vec][w] = {$urandom(), $urandom()};
      b_cw1[vec][w] = b_cw0[vec][w] ^ value;
      b_rw[vec][w] = value;
      b_rs[vec][w] = '1;
      if (w == last && bytes % 8 != 0) begin
        b_rs[vec][w] = StrbW'((1 << (bytes % 8)) - 1);
        for (int b = bytes % 8; b < 8; b++) b_rw[vec][w][8*b+:8] = 8'($urandom());
      end
      if (w == last) begin
        for (int i = 0; i < pad_bits; i++) begin
          int bit_pos;
          bit_pos = 8 * ((bytes - 1) % 8) + 7 - i;
          b_cw1[vec][w][bit_pos] = b_cw0[vec][w][bit_pos];
          b_rw[vec][w][bit_pos] = 1'b0;
        end
      end
    end
  endfunction

  function automatic int random_field_bit(input logic [StrbW-1:0] strb);
    int b;
    do b = $urandom_range(0, 63); while (!strb[b/8]);
    return b;
  endfunction

  // tampering of the received vector, seen by both passes
  typedef enum int {
    TamperNone,
    TamperAt,
    TamperPadding,
    TamperSeveral,
    TamperOutside
  } tamper_e;

  function automatic void tamper(input int vec, input tamper_e kind, input int pos);
    int w, last;
    last = b_words[vec] - 1;
    unique case (kind)
      TamperNone: ;
      TamperAt: begin
        w = (pos < 0) ? $urandom_range(0, last) : pos;
        b_rw[vec][w][random_field_bit(b_rs[vec][w])] ^= 1'b1;
      end
      TamperPadding: begin
        // a set bit at or above the bit length in the last byte of the field
        b_rw[vec][last][8*((b_bytes[vec]-1)%8)+7-$urandom_range(0, b_pad[vec]-1)] ^= 1'b1;
      end
      TamperSeveral: begin
        for (int k = 0; k < 4; k++) begin
          w = $urandom_range(0, last);
          b_rw[vec][w][random_field_bit(b_rs[vec][w])] ^= 1'b1;
        end
      end
      TamperOutside: begin
        // only bytes outside the strobes differ, which is still a match
        for (int b = 0; b < 8; b++) if (!b_rs[vec][last][b]) b_rw[vec][last][8*b] ^= 1'b1;
      end
      default: ;
    endcase
  endfunction

  // faults of one pass's stream or step: a transient reaches one pass only
  typedef enum int {
    FaultNone,
    FaultFlip,
    FaultShort,
    FaultLong,
    FaultEmpty,
    FaultStrb,
    FaultEarlyLast,
    FaultSkip
  } fault_e;

  // the stream of one compare step from the base vector and the fault, and the model's update
  function automatic void make_step(input int vec, input int pass, input fault_e fault);
    int n, last, k, taken, strobed_bytes;
    logic equal;
    n = b_words[vec];
    for (int w = 0; w < n; w++) begin
      cw0[w] = b_cw0[vec][w];
      cw1[w] = b_cw1[vec][w];
      rw[w]  = b_rw[vec][w];
      rs[w]  = b_rs[vec][w];
      rl[w]  = (w == n - 1);
    end
    unique case (fault)
      FaultFlip: begin
        k = $urandom_range(0, n - 1);
        rw[k][random_field_bit(rs[k])] ^= 1'b1;
      end
      FaultShort: begin
        n--;
        rl[n-1] = 1'b1;
      end
      FaultLong: begin
        // an extra word that matches, so only the counts tell
        rl[n-1] = 1'b0;
        rw[n]   = {$urandom(), $urandom()};
        cw0[n]  = {$urandom(), $urandom()};
        cw1[n]  = cw0[n] ^ rw[n];
        rs[n]   = '1;
        rl[n]   = 1'b1;
        n++;
      end
      FaultEmpty: begin
        // an extra word with every strobe clear, so only the word count tells
        rl[n-1] = 1'b0;
        rw[n]   = {$urandom(), $urandom()};
        cw0[n]  = {$urandom(), $urandom()};
        cw1[n]  = {$urandom(), $urandom()};
        rs[n]   = '0;
        rl[n]   = 1'b1;
        n++;
      end
      FaultStrb: begin
        k = $urandom_range(0, StrbW - 1);
        for (int w = 0; w < n; w++) rs[w][k] = 1'b0;
      end
      FaultEarlyLast: begin
        k = $urandom_range(0, n - 2);
        rl[k] = 1'b1;
      end
      default: ;
    endcase
    n_words = n;

    // the model takes every word up to the first last
    last = 0;
    while (!rl[last]) last++;
    taken = last + 1;
    equal = 1'b1;
    strobed_bytes = 0;
    for (int w = 0; w < taken; w++) begin
      for (int b = 0; b < 8; b++) begin
        if (rs[w][b]) begin
          strobed_bytes++;
          if ((cw0[w][8*b+:8] ^ cw1[w][8*b+:8]) != rw[w][8*b+:8]) equal = 1'b0;
        end
      end
    end
    m_words[pass] += taken;
    m_bytes[pass] += strobed_bytes;
    m_eq[pass] &= equal;
  endfunction

  // configuration of the next job
  int cfg_l, cfg_n;
  tamper_e cfg_tamper[2];
  int cfg_tamper_pos[2];
  fault_e cfg_fault[2][2];
  logic cfg_skip_init[2];
  int cfg_bar_loads, cfg_prime_loads, cfg_selects, cfg_cut;
  logic cfg_write_first;

  function automatic void cfg_plain(input int l_bits, input int n_bits);
    cfg_l = l_bits;
    cfg_n = n_bits;
    for (int i = 0; i < 2; i++) begin
      cfg_tamper[i] = TamperNone;
      cfg_tamper_pos[i] = -1;
      cfg_skip_init[i] = 1'b0;
      for (int j = 0; j < 2; j++) cfg_fault[i][j] = FaultNone;
    end
    cfg_bar_loads = 1;
    cfg_prime_loads = 1;
    cfg_selects = 1;
    cfg_cut = -1;
    cfg_write_first = 1'b1;
  endfunction

  // outcome counts over the run
  int outcome_prime = 0, outcome_bar = 0, outcome_rand = 0, outcome_none = 0;

  // a key load from the squeeze: four fresh words of two shares
  task automatic load_key(input dpk_cmp_mode_e mode);
    logic [KeyW-1:0] k0, k1;
    int cycles, drawn;
    for (int w = 0; w < int'(KeyWords); w++) begin
      kw0[w] = {$urandom(), $urandom()};
      kw1[w] = {$urandom(), $urandom()};
      k0[WordW*w+:WordW] = kw0[w];
      k1[WordW*w+:WordW] = kw1[w];
    end
    n_kw = KeyWords;
    feed_kw = 1'b1;
    run_cmd(mode, CmpPassA, 1'b0, cycles, drawn);
    figure("key register load", cycles, drawn);
    if (kw_ptr != int'(KeyWords)) begin
      $error("key load: %0d of %0d words taken", kw_ptr, KeyWords);
      errors++;
    end
    if (mode == CmpKeyBar) begin
      if (m_bar_loads == 0) begin
        m_bar0 = k0;
        m_bar1 = k1;
      end
      m_bar_loads++;
    end else begin
      if (m_prime_loads == 0) begin
        m_prime0 = k0;
        m_prime1 = k1;
      end
      m_prime_loads++;
    end
  endtask

  task automatic do_init(input int pass);
    int cycles, drawn;
    run_cmd(CmpInit, dpk_cmp_pass_e'(pass), 1'b0, cycles, drawn);
    figure("init", cycles, drawn);
    m_eq[pass] = 1'b1;
    m_words[pass] = 0;
    m_bytes[pass] = 0;
    m_exp_words[pass] = (cfg_l + 63) / 64 + (cfg_n + 63) / 64;
    m_exp_bytes[pass] = (cfg_l + 7) / 8 + (cfg_n + 7) / 8;
  endtask

  int words_extra = -1;

  task automatic do_words(input int vec, input int pass, input fault_e fault);
    int cycles, drawn, expect_taken;
    make_step(vec, pass, fault);
    expect_taken = 0;
    while (!rl[expect_taken]) expect_taken++;
    expect_taken++;
    feed_words = 1'b1;
    run_cmd(CmpWords, dpk_cmp_pass_e'(pass), 1'b0, cycles, drawn);
    if (taken_words != expect_taken) begin
      $error("words: %0d of %0d words taken", taken_words, expect_taken);
      errors++;
    end
    // one draw per word and a fixed drain
    if (words_extra < 0) words_extra = drawn - expect_taken;
    if (drawn - expect_taken != words_extra) begin
      $error("words: %0d draws over %0d words, drain of %0d before", drawn, expect_taken,
             words_extra);
      errors++;
    end
    figure($sformatf("words %0d", expect_taken), cycles, drawn);
  endtask

  // output loads in each cycle of a select; the last word lands as the select ends
  int load_trace[$];

  always @(negedge clk) begin
    if (rec_sel && (dut.state_q == dpk_cmp_pkg::StSelect || dut.state_q == dpk_cmp_pkg::StSelEnd))
    begin
      load_trace.push_back(int'(dut.out_loads_q));
    end
  end

  // A select from a cleared unit loads the same words in the same cycles whatever the passes
  // found. The first such select without gaps gives the reference, and each outcome is counted
  // as it is compared with it.
  int trace_ref[$];
  int trace_seen[3] = '{0, 0, 0};

  function automatic void check_trace(input int start, input int outcome);
    int value;
    value = start;
    foreach (load_trace[i]) begin
      if (load_trace[i] == value) continue;
      if (load_trace[i] != value + 1) begin
        $error("select: output loads went from %0d to %0d", value, load_trace[i]);
        errors++;
        return;
      end
      value++;
    end
    if (value != start + int'(KeyWords) - 1) begin
      $error("select: output loads reached %0d from %0d before its end", value, start);
      errors++;
    end
    if (start != 0 || gaps != 0) return;
    if (trace_ref.size() == 0) trace_ref = load_trace;
    if (load_trace != trace_ref) begin
      $error("select: output loads over %0d cycles differ from the first select's %0d",
             load_trace.size(), trace_ref.size());
      errors++;
    end
    trace_seen[outcome]++;
  endfunction

  // a select cut short: its draw counter jumps to the last draw after the given number of draws
  task automatic cut_select(input int cut);
    int t;
    t = 0;
    do begin
      @(negedge clk);
      t++;
    end while (!(dut.state_q == dpk_cmp_pkg::StSelect && int'(dut.phase_q) == cut) && t < 100);
    if (t < 100) dut.phase_q = dpk_cmp_pkg::PhaseW'(dpk_cmp_pkg::SelDraws - 1);
  endtask

  // the infective select, recomputed with the R words that this testbench supplied
  task automatic do_select(input int cut);
    int cycles, drawn, start, outcome;
    logic a_eq, b_eq, loads_ok;
    logic [KeyW-1:0] r_words;
    start = m_loads;
    load_trace.delete();
    if (cut >= 0) begin
      fork
        cut_select(cut);
      join_none
    end
    rec_sel = 1'b1;
    run_cmd(CmpSelect, CmpPassA, 1'b0, cycles, drawn);
    rec_sel = 1'b0;

    // the last draw still loads a word, so a cut select loads at least one
    if (cut >= 0) begin
      m_loads += (cut == 0) ? 1 : cut;
      m_out_exact = 1'b0;
      check_loads($sformatf("select cut after %0d draws", cut));
      return;
    end

    figure("select", cycles, drawn);
    if (drawn != int'(KeyWords) + 1) begin
      $error("select: %0d draws", drawn);
      errors++;
    end
    for (int w = 0; w < int'(KeyWords); w++) begin
      r_words[WordW*w+:WordW] = sel_rand[w+1][RandRLsb+:WordW];
    end
    a_eq = pass_equal(0);
    b_eq = pass_equal(1);
    loads_ok = m_bar_loads == 1 && m_prime_loads == 1;
    m_out = m_bar0 ^ m_bar1;
    if (a_eq && b_eq) m_out = m_prime0 ^ m_prime1;
    if (a_eq != b_eq || !loads_ok) m_out ^= r_words;
    m_out_exact = 1'b0;
    outcome = (!loads_ok || a_eq != b_eq) ? 2 : a_eq ? 0 : 1;
    if (outcome == 2) outcome_rand++;
    else if (outcome == 0) outcome_prime++;
    else outcome_bar++;
    m_loads += KeyWords;
    check_loads("select");
    check_trace(start, outcome);
  endtask

  // a key command that the load count refuses is done in the cycle after its start
  localparam int RefusedCycles = 2;

  // key write of one share: four words of the output register, word 0 first, or no word at all
  // unless the output register took exactly one complete select
  task automatic do_write(input logic share, output logic [KeyW-1:0] got);
    int cycles, drawn;
    logic allowed;
    allowed = key_allowed();
    check_loads("key write");
    run_cmd(CmpKeyWrite, CmpPassA, share, cycles, drawn);
    got = '0;
    if (!allowed) begin
      figure("key write refused", cycles, drawn);
      if (wr_count0 != 0 || wr_count1 != 0 || (gaps == 0 && cycles != RefusedCycles)) begin
        $error("refused key write share %0d: %0d and %0d words, %0d cycles", share, wr_count0,
               wr_count1, cycles);
        errors++;
      end
      return;
    end
    figure("key write", cycles, drawn);
    if ((share ? wr_count1 : wr_count0) != int'(KeyWords) || (share ? wr_count0 : wr_count1) != 0
        || wr_last_at != int'(KeyWords) - 1) begin
      $error("key write share %0d: %0d and %0d words, last on %0d", share, wr_count0, wr_count1,
             wr_last_at);
      errors++;
    end
    for (int w = 0; w < int'(KeyWords); w++) begin
      got[WordW*w+:WordW] = share ? wr_got1[w] : wr_got0[w];
    end
    if (m_out_exact && got != (share ? m_out1 : m_out0)) begin
      $error("key write share %0d: %h, expected %h", share, got, share ? m_out1 : m_out0);
      errors++;
    end
  endtask

  // key port beats: share 0, a zero cycle, share 1, both tagged with the context
  task automatic check_beats(input string what, input logic [CtxW-1:0] job_ctx);
    logic [KeyW-1:0] k_port;
    if (beats != 2) begin
      $error("%s: %0d beats", what, beats);
      errors++;
      return;
    end
    k_port = beat_data[0] ^ beat_data[1];
    if (k_port != m_out || beat_share[0] != 1'b0 || beat_share[1] != 1'b1
        || beat_ctx[0] != job_ctx || beat_ctx[1] != job_ctx || gap_cycles < 1
        || (gaps == 0 && gap_cycles != 1)) begin
      $error("%s: key %h expected %h, shares %0b %0b, ctx %0d %0d of %0d, gap %0d", what, k_port,
             m_out, beat_share[0], beat_share[1], beat_ctx[0], beat_ctx[1], job_ctx, gap_cycles);
      errors++;
    end
    if (m_out_exact && (beat_data[0] != m_out0 || beat_data[1] != m_out1)) begin
      $error("%s: beats are not the loaded shares", what);
      errors++;
    end
  endtask

  task automatic do_key_out(input logic [CtxW-1:0] job_ctx);
    int cycles, drawn;
    logic allowed;
    allowed = key_allowed();
    check_loads("key out");
    ctx = job_ctx;
    run_cmd(CmpKeyOut, CmpPassA, 1'b0, cycles, drawn);
    if (!allowed) begin
      figure("key out refused", cycles, drawn);
      if (beats != 0 || (gaps == 0 && cycles != RefusedCycles)) begin
        $error("refused key out: %0d beats, %0d cycles", beats, cycles);
        errors++;
      end
      return;
    end
    figure("key out", cycles, drawn);
    check_beats("key out", job_ctx);
  endtask

  // encapsulation's key from the scratch into the output register and out of the port
  task automatic do_key_load(input logic [CtxW-1:0] job_ctx);
    int cycles, drawn;
    ctx = job_ctx;
    for (int w = 0; w < int'(KeyWords); w++) begin
      sw0[w] = {$urandom(), $urandom()};
      sw1[w] = {$urandom(), $urandom()};
      m_out0[WordW*w+:WordW] = sw0[w];
      m_out1[WordW*w+:WordW] = sw1[w];
    end
    m_out = m_out0 ^ m_out1;
    m_out_exact = 1'b1;
    n_scr = KeyWords;
    feed_scr = 1'b1;
    run_cmd(CmpKeyLoad, CmpPassA, 1'b0, cycles, drawn);
    if (scr_ptr != int'(KeyWords)) begin
      $error("key load: %0d scratch words taken", scr_ptr);
      errors++;
    end
    m_loads += KeyWords;
    check_loads("key load");
    if (!key_allowed()) begin
      figure("key load refused", cycles, drawn);
      if (beats != 0) begin
        $error("key load after other loads: %0d beats", beats);
        errors++;
      end
      return;
    end
    figure("key load and out", cycles, drawn);
    check_beats("key load", job_ctx);
  endtask

  // one decapsulation's worth: loads of K_bar and K', both passes over v then u, the select and
  // the key writes and key port, then the final clear
  task automatic run_job(input logic [CtxW-1:0] job_ctx);
    logic [KeyW-1:0] got0, got1;
    logic delivered;
    ctx = job_ctx;
    clear_unit();
    model_clear();
    param = '0;
    param.l = NW'(cfg_l);
    param.n = NW'(cfg_n);
    param.l_words = WordCountW'((cfg_l + 63) / 64);
    param.m = WordCountW'((cfg_n + 63) / 64);

    repeat (cfg_bar_loads) load_key(CmpKeyBar);
    repeat (cfg_prime_loads) load_key(CmpKeyPrime);

    for (int p = 0; p < 2; p++) if (!cfg_skip_init[p]) do_init(p);

    make_vector(0, cfg_l);
    make_vector(1, cfg_n);
    for (int vec = 0; vec < 2; vec++) begin
      tamper(vec, cfg_tamper[vec], cfg_tamper_pos[vec]);
      for (int p = 0; p < 2; p++) begin
        if (cfg_fault[p][vec] != FaultSkip) do_words(vec, p, cfg_fault[p][vec]);
      end
    end

    // The cut is a fault, which the bound checkers of the fault-free select would report. They
    // are off for the cut select only, and the checks of the key steps that follow stay on.
    for (int k = 0; k < cfg_selects; k++) begin
      if (k == cfg_selects - 1 && cfg_cut >= 0) begin
        $assertoff(0, dut);
        do_select(cfg_cut);
        $asserton(0, dut);
      end else begin
        do_select(-1);
      end
    end

    // the output register keeps its value over every delivery, and a count other than exactly
    // one complete select lets no delivery through
    delivered = key_allowed();
    if (!delivered) outcome_none++;
    if (!cfg_write_first) do_key_out(job_ctx);
    do_write(1'b0, got0);
    do_write(1'b1, got1);
    if (delivered && (got0 ^ got1) != m_out) begin
      $error("key writes: %h, expected %h", got0 ^ got1, m_out);
      errors++;
    end
    if (delivered && (got0 ^ got1) == '0) begin
      $error("key writes: a zero key delivered");
      errors++;
    end
    if (delivered && (got0 == m_out || got0 == m_bar0 || got0 == m_prime0)) begin
      $error("select: share 0 not masked afresh");
      errors++;
    end
    if (cfg_write_first) do_key_out(job_ctx);
    if (delivered && (beat_data[0] != got0 || beat_data[1] != got1)) begin
      $error("key port and key writes differ");
      errors++;
    end

    clear_unit();
  endtask

  // an offered beat, the gap or the share 1 beat is stopped by the clear alone, or by the enable's
  // fall and the clear with the returning enable; point 0 stops a key load in its scratch words
  task automatic abort_key(input dpk_cmp_mode_e mode, input int point, input int by_enable);
    int t, taken;
    ctx = CtxW'($urandom());
    if (mode == CmpKeyOut) begin
      // the output register is filled by a whole key load first
      force key_ready = 1'b1;
      do_key_load(ctx);
    end
    for (int w = 0; w < int'(KeyWords); w++) begin
      sw0[w] = {$urandom(), $urandom()};
      sw1[w] = {$urandom(), $urandom()};
    end
    n_scr = KeyWords;
    feed_scr = (mode == CmpKeyLoad);
    force key_ready = 1'b0;
    force stall_scr = 1'b0;
    @(negedge clk);
    cmd   = '{mode: mode, pass: CmpPassA, share: 1'b0};
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t = 0;
    taken = 0;
    if (point == 0) begin
      while (scr_ptr < 2 && t < 100) begin
        @(negedge clk);
        t++;
      end
    end else begin
      while (!key_valid && t < 100) begin
        @(negedge clk);
        t++;
      end
      if (!key_valid || key_share) begin
        $error("abort: share 0 not offered");
        errors++;
      end
    end
    if (point >= 2) begin
      force key_ready = 1'b1;
      @(negedge clk);
      force key_ready = 1'b0;
      taken = 1;
      if (key_valid || key_data != '0) begin
        $error("abort: no zero cycle after share 0");
        errors++;
      end
    end
    if (point == 3) begin
      while (!(key_valid && key_share) && t < 100) begin
        @(negedge clk);
        t++;
      end
      if (!key_valid || !key_share) begin
        $error("abort: share 1 not offered");
        errors++;
      end
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    if (point == 1) repeat ($urandom_range(0, 3)) @(negedge clk);
    force key_ready = 1'b1;
    if (by_enable != 0) begin
      en_on = 1'b0;
      #1;
      if (key_valid || key_data != '0 || key_ctx != '0 || key_share) begin
        $error("stop: beat not withdrawn with the enable");
        errors++;
      end
      repeat ($urandom_range(1, 3)) @(negedge clk);
      en_on = 1'b1;
    end
    clear = 1'b1;
    #1;
    if (key_valid || key_data != '0) begin
      $error("abort: key port not dropped with the clear");
      errors++;
    end
    @(negedge clk);
    clear = 1'b0;
    feed_scr = 1'b0;
    release stall_scr;
    repeat (8) begin
      if (key_valid || key_data != '0) begin
        $error("abort: key port not dropped");
        errors++;
      end
      @(negedge clk);
    end
    if (beats != taken) begin
      $error("abort at %0d: %0d beats taken, expected %0d", point, beats, taken);
      errors++;
    end
    // the clear left the output register and its count zero, so a key out now gives nothing
    model_clear();
    check_output_zero("abort");
    do_key_out(ctx);
    release key_ready;
  endtask

  // reset with a beat on the port
  task automatic reset_in_key_out();
    int t;
    force key_ready = 1'b0;
    do_key_load_start();
    t = 0;
    while (!key_valid && t < 100) begin
      @(negedge clk);
      t++;
    end
    if (!key_valid) begin
      $error("reset: no beat offered");
      errors++;
    end
    // reset between edges, as the asynchronous input allows
    #1 rst_n = 1'b0;
    #2;
    if (key_valid || key_data != '0) begin
      $error("reset: key port not low at once");
      errors++;
    end
    feed_scr = 1'b0;
    release key_ready;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    model_clear();
    check_output_zero("reset");
    do_key_out(ctx);
  endtask

  task automatic do_key_load_start();
    ctx = CtxW'($urandom());
    for (int w = 0; w < int'(KeyWords); w++) begin
      sw0[w] = {$urandom(), $urandom()};
      sw1[w] = {$urandom(), $urandom()};
    end
    n_scr = KeyWords;
    feed_scr = 1'b1;
    @(negedge clk);
    cmd   = '{mode: CmpKeyLoad, pass: CmpPassA, share: 1'b0};
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // a job stopped in one of its steps by the clear, or by the enable's fall and then the clear
  typedef enum int {
    StopWords,
    StopSelect,
    StopWrite,
    StopKeyBar,
    StopKeyLoad,
    StopResetWords
  } stop_e;

  task automatic stop_in(input stop_e where, input int by_enable);
    int t, cycles, drawn;
    clear_unit();
    model_clear();
    cfg_plain(64 * 40, 64 * 40 - 3);
    param.l = NW'(cfg_l);
    param.n = NW'(cfg_n);
    param.l_words = WordCountW'((cfg_l + 63) / 64);
    param.m = WordCountW'((cfg_n + 63) / 64);
    if (where != StopKeyBar) load_key(CmpKeyBar);
    load_key(CmpKeyPrime);
    do_init(0);
    make_vector(0, cfg_l);
    make_vector(1, cfg_n);
    if (where == StopWrite) do_select(-1);
    @(negedge clk);
    unique case (where)
      StopWords, StopResetWords: begin
        make_step(0, 0, FaultNone);
        feed_words = 1'b1;
        cmd = '{mode: CmpWords, pass: CmpPassA, share: 1'b0};
      end
      StopSelect: cmd = '{mode: CmpSelect, pass: CmpPassA, share: 1'b0};
      StopWrite:  cmd = '{mode: CmpKeyWrite, pass: CmpPassA, share: 1'b1};
      StopKeyBar: begin
        for (int w = 0; w < int'(KeyWords); w++) begin
          kw0[w] = {$urandom(), $urandom()};
          kw1[w] = {$urandom(), $urandom()};
        end
        n_kw = KeyWords;
        feed_kw = 1'b1;
        cmd = '{mode: CmpKeyBar, pass: CmpPassA, share: 1'b0};
      end
      default: begin
        for (int w = 0; w < int'(KeyWords); w++) begin
          sw0[w] = {$urandom(), $urandom()};
          sw1[w] = {$urandom(), $urandom()};
        end
        n_scr = KeyWords;
        feed_scr = 1'b1;
        cmd = '{mode: CmpKeyLoad, pass: CmpPassA, share: 1'b0};
      end
    endcase
    force wr_ready = 1'b1;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t = 0;
    while (t < 1000 && (where == StopWords || where == StopResetWords ? taken_words < 10
        : where == StopSelect ? sel_draws < 2 : where == StopWrite ? wr_count1 < 2
        : where == StopKeyBar ? kw_ptr < 2 : scr_ptr < 2))
    begin
      @(negedge clk);
      t++;
    end
    release wr_ready;
    if (where == StopResetWords) begin
      #1 rst_n = 1'b0;
      #3 rst_n = 1'b1;
      @(negedge clk);
    end else begin
      // a stop by the enable with a word held for want of a draw, which the sources withdraw
      // before the clear
      if (by_enable != 0) begin
        force prng_valid = 1'b0;
        @(negedge clk);
        en_on = 1'b0;
        @(negedge clk);
        feed_words = 1'b0;
        feed_kw = 1'b0;
        feed_scr = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        release prng_valid;
        en_on = 1'b1;
      end
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
    end
    feed_words = 1'b0;
    feed_kw = 1'b0;
    feed_scr = 1'b0;
    // nothing of the stopped job is left: the output register and its count are zero, and the
    // key writes give nothing
    model_clear();
    check_output_zero($sformatf("stop %0d", where));
    begin
      logic [KeyW-1:0] got;
      do_write(1'b0, got);
      do_write(1'b1, got);
    end
  endtask

  // a fault on one pass's stream, and the same fault on both
  function automatic fault_e random_fault();
    return fault_e'($urandom_range(int'(FaultFlip), int'(FaultSkip)));
  endfunction

  initial begin
    int cases;
    if (!$value$plusargs("gaps=%d", gaps)) gaps = 0;
    if (!$value$plusargs("cases=%d", cases)) cases = 24;
    param = '0;
    cmd = '{mode: CmpInit, pass: CmpPassA, share: 1'b0};
    rst_n = 1'b0;
    en_on = 1'b1;
    clear = 1'b0;
    start = 1'b0;
    ctx = '0;
    feed_words = 1'b0;
    feed_kw = 1'b0;
    feed_scr = 1'b0;
    rec_sel = 1'b0;
    n_words = 0;
    n_kw = 0;
    n_scr = 0;
    model_clear();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // equal vectors give K', in both delivery orders
    cfg_plain(3 * 64 - 5, 251);
    run_job(4'd1);
    cfg_write_first = 1'b0;
    run_job(4'd2);

    // one bit differing at each word position of v and of u gives K_bar, and the same bit reaching
    // one pass only gives K_bar ^ R
    for (int vec = 0; vec < 2; vec++) begin
      for (int pos = 0; pos < (vec == 0 ? 3 : 4); pos++) begin
        cfg_plain(3 * 64 - 5, 251);
        cfg_tamper[vec] = TamperAt;
        cfg_tamper_pos[vec] = pos;
        run_job(CtxW'(pos));
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int vec = 0; vec < 2; vec++) begin
        cfg_plain(3 * 64 - 5, 251);
        cfg_fault[p][vec] = FaultFlip;
        run_job(CtxW'(4 + p));
      end
    end

    // padding: a set padding bit is a mismatch, bytes outside the strobes are not compared
    for (int vec = 0; vec < 2; vec++) begin
      cfg_plain(3 * 64 - 5, 251);
      cfg_tamper[vec] = TamperPadding;
      run_job(4'd6);
      cfg_plain(3 * 64 - 5, 251);
      cfg_tamper[vec] = TamperOutside;
      run_job(4'd7);
    end

    // wrong counts in one pass give K_bar ^ R, in both passes K_bar; skipped steps and inits too
    for (int f = int'(FaultShort); f <= int'(FaultSkip); f++) begin
      for (int p = 0; p < 2; p++) begin
        for (int vec = 0; vec < 2; vec++) begin
          cfg_plain(3 * 64 - 5, 251);
          cfg_fault[p][vec] = fault_e'(f);
          run_job(CtxW'(f));
        end
      end
      cfg_plain(3 * 64 - 5, 251);
      cfg_fault[0][1] = fault_e'(f);
      cfg_fault[1][1] = fault_e'(f);
      run_job(CtxW'(f));
    end
    for (int p = 0; p < 2; p++) begin
      cfg_plain(3 * 64 - 5, 251);
      cfg_skip_init[p] = 1'b1;
      run_job(4'd8);
    end
    cfg_plain(3 * 64 - 5, 251);
    cfg_skip_init[0] = 1'b1;
    cfg_skip_init[1] = 1'b1;
    run_job(4'd8);

    // a second or a missing key load infects the key with R, equal or not
    for (int bar = 0; bar < 3; bar++) begin
      for (int prime = 0; prime < 3; prime++) begin
        if (bar == 1 && prime == 1) continue;
        cfg_plain(3 * 64 - 5, 251);
        cfg_bar_loads   = bar;
        cfg_prime_loads = prime;
        run_job(4'd9);
        cfg_plain(3 * 64 - 5, 251);
        cfg_bar_loads   = bar;
        cfg_prime_loads = prime;
        cfg_tamper[1]   = TamperAt;
        run_job(4'd9);
      end
    end

    // No select, a select cut short after each number of draws, and two selects: the key writes
    // and the key port give nothing and end at once, on equal and on differing inputs.
    for (int vec = 0; vec < 2; vec++) begin
      cfg_plain(3 * 64 - 5, 251);
      cfg_selects = 0;
      if (vec == 1) cfg_tamper[1] = TamperAt;
      cfg_write_first = vec;
      run_job(4'd10);
      for (int cut = 0; cut < int'(KeyWords); cut++) begin
        cfg_plain(3 * 64 - 5, 251);
        cfg_cut = cut;
        if (vec == 1) cfg_tamper[0] = TamperAt;
        run_job(4'd10);
      end
      cfg_plain(3 * 64 - 5, 251);
      cfg_selects = 2;
      if (vec == 1) cfg_tamper[1] = TamperAt;
      cfg_write_first = vec;
      run_job(4'd10);
    end

    // the smallest parameter set's sizes: l = 17,664 and n = 17,669
    cfg_plain(17664, 17669);
    run_job(4'd3);
    cfg_plain(17664, 17669);
    cfg_tamper[1] = TamperPadding;
    run_job(4'd3);
    cfg_plain(17664, 17669);
    cfg_fault[1][0] = FaultFlip;
    run_job(4'd3);

    // encapsulation's key load, and a key load after a select, which overfills the count
    clear_unit();
    model_clear();
    do_key_load(4'd11);
    clear_unit();
    model_clear();
    do_select(-1);
    do_key_load(4'd11);
    clear_unit();

    // random sizes, tampering and faults
    for (int c = 0; c < cases; c++) begin
      int l_bits, n_bits;
      l_bits = 64 * $urandom_range(1, 20) - ((c % 2 == 0) ? 0 : $urandom_range(1, 7));
      n_bits = (c % 5 == 0) ? $urandom_range(9, 63) : $urandom_range(65, 2000);
      if (n_bits % 8 == 0) n_bits++;
      cfg_plain(l_bits, n_bits);
      cfg_write_first = c % 2;
      if (c % 3 == 0) cfg_tamper[0] = tamper_e'($urandom_range(0, 4));
      if (c % 3 == 1) cfg_tamper[1] = tamper_e'($urandom_range(0, 4));
      if (cfg_tamper[0] == TamperPadding && l_bits % 8 == 0) cfg_tamper[0] = TamperAt;
      if (c % 4 == 2) begin
        cfg_fault[$urandom_range(0, 1)][$urandom_range(0, 1)] = random_fault();
      end
      for (int vec = 0; vec < 2; vec++) begin
        for (int p = 0; p < 2; p++) begin
          if (cfg_fault[p][vec] == FaultShort || cfg_fault[p][vec] == FaultEarlyLast) begin
            if ((vec == 0 ? l_bits : n_bits) <= 64) cfg_fault[p][vec] = FaultFlip;
          end
        end
      end
      run_job(CtxW'($urandom()));
    end

    // stops and resets in the middle, each followed by a clean job
    for (int point = 0; point < 4; point++) begin
      for (int by_enable = 0; by_enable < 2; by_enable++) begin
        abort_key(CmpKeyLoad, point, by_enable);
        if (point > 0) abort_key(CmpKeyOut, point, by_enable);
        cfg_plain(4 * 64, 300);
        run_job(CtxW'(point));
      end
    end
    for (int where = int'(StopWords); where <= int'(StopKeyLoad); where++) begin
      for (int by_enable = 0; by_enable < 2; by_enable++) begin
        stop_in(stop_e'(where), by_enable);
        cfg_plain(4 * 64, 300);
        cfg_tamper[0] = (by_enable != 0) ? TamperAt : TamperNone;
        run_job(4'd12);
      end
    end
    stop_in(StopResetWords, 0);
    cfg_plain(4 * 64, 300);
    run_job(4'd13);
    reset_in_key_out();
    cfg_plain(4 * 64, 300);
    cfg_tamper[1] = TamperSeveral;
    run_job(4'd14);
    cfg_plain(4 * 64, 300);
    run_job(4'd15);

    if (outcome_prime == 0 || outcome_bar == 0 || outcome_rand == 0 || outcome_none == 0) begin
      $error("outcomes not all covered: K' %0d, K_bar %0d, with R %0d, none %0d", outcome_prime,
             outcome_bar, outcome_rand, outcome_none);
      errors++;
    end
    if (gaps == 0 && (trace_seen[0] == 0 || trace_seen[1] == 0 || trace_seen[2] == 0)) begin
      $error("select loads not compared for every outcome: %0d %0d %0d", trace_seen[0],
             trace_seen[1], trace_seen[2]);
      errors++;
    end

    if (errors == 0) begin
      if (gaps == 0) begin
        $display("figures: init %0d cycles %0d draws, key register load %0d cycles",
                 cycles_seen["init"], draws_seen["init"], cycles_seen["key register load"]);
        $display("figures: 4 words %0d cycles %0d draws, 553 words %0d cycles %0d draws",
                 cycles_seen["words 4"], draws_seen["words 4"],
                 cycles_seen["words 277"] + cycles_seen["words 276"],
                 draws_seen["words 277"] + draws_seen["words 276"]);
        $display("figures: select %0d cycles %0d draws, key write %0d cycles",
                 cycles_seen["select"], draws_seen["select"], cycles_seen["key write"]);
        $display("figures: key out %0d cycles, key load and out %0d cycles",
                 cycles_seen["key out"], cycles_seen["key load and out"]);
        $display("figures: refused key write %0d cycles, refused key out %0d cycles",
                 cycles_seen["key write refused"], cycles_seen["key out refused"]);
      end
      $display("PASS tb_cmp gaps=%0d: K' %0d, K_bar %0d, with R %0d, none %0d", gaps,
               outcome_prime, outcome_bar, outcome_rand, outcome_none);
    end else begin
      $display("FAIL tb_cmp: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(10 * 20000000);
    $error("global time-out");
    $finish;
  end

endmodule
