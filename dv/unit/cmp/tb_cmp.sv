module tb_cmp;

  import dpk_pkg::*;

  localparam int unsigned MaxVecWords = 300;
  localparam int unsigned Timeout = 20000;

  logic clk, rst_n;
  logic en, en_on, en_drop, clear, start, done;
  dpk_cmp_cmd_t cmd;
  dpk_param_t   param;
  dpk_strm_t acc_strm0, acc_strm1, ct_strm, scr_strm0, scr_strm1, out_strm0, out_strm1;
  logic acc_ready, ct_ready, scr_ready, out_ready;
  logic [CtxW-1:0] ctx;
  logic key_valid, key_ready, key_share;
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
      .scratch_cmp_strm0_i(scr_strm0),
      .scratch_cmp_strm1_i(scr_strm1),
      .cmp_scratch_ready_o(scr_ready),
      .cmp_scratch_strm0_o(out_strm0),
      .cmp_scratch_strm1_o(out_strm1),
      .scratch_cmp_ready_i(out_ready),
      .host_cmp_ctx_i     (ctx),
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
  logic [WordW-1:0] cw0[MaxVecWords];
  logic [WordW-1:0] cw1[MaxVecWords];
  logic [WordW-1:0] rw[MaxVecWords];
  logic [StrbW-1:0] rs[MaxVecWords];
  logic [WordW-1:0] sw0[8];
  logic [WordW-1:0] sw1[8];
  int n_words, n_scr;
  int word_ptr, scr_ptr;
  logic feed_words, feed_scr, armed_q;
  logic stall_acc, stall_ct, stall_scr, stall_out, stall_key;

  // computed words, two shares, and received words, each stream with its own gaps
  always_comb begin
    acc_strm0 = '0;
    acc_strm1 = '0;
    ct_strm   = '0;
    if (feed_words && armed_q && word_ptr < n_words && !stall_acc) begin
      acc_strm0 = '{
          valid: 1'b1,
          last: word_ptr == n_words - 1,
          strb: rs[word_ptr],
          data: cw0[word_ptr]
      };
      acc_strm1 = '{
          valid: 1'b1,
          last: word_ptr == n_words - 1,
          strb: rs[word_ptr],
          data: cw1[word_ptr]
      };
    end
    if (feed_words && armed_q && word_ptr < n_words && !stall_ct) begin
      ct_strm = '{
          valid: 1'b1,
          last: word_ptr == n_words - 1,
          strb: rs[word_ptr],
          data: rw[word_ptr]
      };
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

  // The enable pauses anywhere but in a key command, which the sequencer holds enabled until done
  // and drops only on a stop, followed by the clear.
  logic key_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) key_cmd_q <= 1'b0;
    else if (en && (clear || start)) key_cmd_q <= !clear && (cmd.mode == CmpKeyOut);
    else if (done) key_cmd_q <= 1'b0;
  end

  assign en = en_on && !(en_drop && !start && !clear && !key_cmd_q);
  assign out_ready = !stall_out;
  assign key_ready = !stall_key;

  // a source keeps its word once offered; gaps only start between words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_acc  <= 1'b0;
      stall_ct   <= 1'b0;
      stall_scr  <= 1'b0;
      stall_out  <= 1'b0;
      stall_key  <= 1'b0;
      en_drop    <= 1'b0;
      prng_valid <= 1'b0;
      prng_rand  <= '0;
    end else begin
      if (!acc_strm0.valid || acc_ready) stall_acc <= (gaps != 0) && ($urandom_range(0, 3) == 0);
      if (!ct_strm.valid || ct_ready) stall_ct <= (gaps != 0) && ($urandom_range(0, 3) == 0);
      if (!scr_strm0.valid || scr_ready) stall_scr <= (gaps != 0) && ($urandom_range(0, 2) == 0);
      stall_out  <= (gaps != 0) && ($urandom_range(0, 2) == 0);
      stall_key  <= (gaps != 0) ? ($urandom_range(0, 2) == 0) : 1'b0;
      en_drop    <= (gaps != 0) && ($urandom_range(0, 7) == 0);
      prng_valid <= (gaps == 0) || ($urandom_range(0, 4) != 0);
      for (int b = 0; b < int'(RandSampW); b += 32) prng_rand[b+:32] <= $urandom();
    end
  end

  // pointers, outputs, key beats and counters
  logic [WordW-1:0] got0[4];
  logic [WordW-1:0] got1[4];
  int out_count, draws, beats, gap_cycles, gap_run;
  logic [KeyW-1:0] beat_data[2];
  logic beat_share[2];
  logic [CtxW-1:0] beat_ctx[2];
  logic in_gap;
  int errors = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_ptr  <= 0;
      scr_ptr   <= 0;
      out_count <= 0;
      draws     <= 0;
      beats     <= 0;
      in_gap    <= 1'b0;
      gap_run   <= 0;
      armed_q   <= 1'b0;
    end else if (start) begin
      // the streams of a command are offered from its start on
      word_ptr   <= 0;
      scr_ptr    <= 0;
      out_count  <= 0;
      beats      <= 0;
      in_gap     <= 1'b0;
      gap_cycles <= -1;
      armed_q    <= 1'b1;
    end else begin
      if (!feed_words && !feed_scr) armed_q <= 1'b0;
      if (acc_ready && acc_strm0.valid) word_ptr <= word_ptr + 1;
      if (scr_ready && scr_strm0.valid) scr_ptr <= scr_ptr + 1;
      if (prng_draw) draws <= draws + 1;
      if (out_strm0.valid && out_ready) begin
        if (out_count < 4) begin
          got0[out_count] <= out_strm0.data;
          got1[out_count] <= out_strm1.data;
        end
        out_count <= out_count + 1;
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

  // the port is zero while not valid, also in reset
  always @(negedge clk) begin
    if (!key_valid && (key_data != '0 || key_ctx != '0 || key_share)) begin
      $error("key port not zero without valid");
      errors++;
    end
  end

  // one command from start to done; returns the cycles taken
  task automatic run_cmd(input dpk_cmp_mode_e mode, output int cycles);
    int t;
    @(negedge clk);
    cmd.mode = mode;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t = 1;
    while (!done && t < Timeout) begin
      @(negedge clk);
      t++;
    end
    if (!done) begin
      $error("mode %0d: no done after %0d cycles", mode, t);
      errors++;
    end
    cycles = t;
    // the streams of a finished command close before the next one is set up
    feed_words = 1'b0;
    feed_scr = 1'b0;
    @(negedge clk);
  endtask

  task automatic clear_unit();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  // words of one compared vector; bytes past the field carry junk that must not count
  function automatic void make_words(input int bytes, input int pad_bits);
    n_words = (bytes + 7) / 8;
    for (int w = 0; w < n_words; w++) begin
      logic [WordW-1:0] value;
      value  = {$urandom(), $urandom()};
      cw0[w] = {$urandom(), $urandom()};
      cw1[w] = cw0[w] ^ value;
      rw[w]  = value;
      rs[w]  = '1;
      if (w == n_words - 1 && bytes % 8 != 0) begin
        rs[w] = StrbW'((1 << (bytes % 8)) - 1);
        for (int b = bytes % 8; b < 8; b++) rw[w][8*b+:8] = 8'($urandom());
      end
      // the computed vector has zeros at and above n; the received one as given
      if (w == n_words - 1 && pad_bits != 0) begin
        for (int i = 0; i < pad_bits; i++) begin
          cw1[w][8*((bytes-1)%8)+7-i] = cw0[w][8*((bytes-1)%8)+7-i];
          rw[w][8*((bytes-1)%8)+7-i]  = 1'b0;
        end
      end
    end
  endfunction

  // bit position inside the field of word w, byte b, bit i
  function automatic void flip(input int w, input int bit_pos);
    rw[w][bit_pos] = ~rw[w][bit_pos];
  endfunction

  function automatic int random_field_bit(input int w);
    int b;
    do b = $urandom_range(0, 63); while (!rs[w][b/8]);
    return b;
  endfunction

  // equality from the recombined shares and the received words, over the strobed bytes
  function automatic logic words_equal();
    for (int w = 0; w < n_words; w++) begin
      for (int b = 0; b < 8; b++) begin
        if (rs[w][b] && ((cw0[w][8*b+:8] ^ cw1[w][8*b+:8]) != rw[w][8*b+:8])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // kinds of tampering
  typedef enum int {
    TamperNone,
    TamperOneBit,
    TamperPadding,
    TamperFirst,
    TamperLast,
    TamperSeveral,
    TamperOutside
  } tamper_e;

  function automatic void tamper(input tamper_e kind, input int pad_bits, input int last_bytes);
    int w, b;
    unique case (kind)
      TamperNone: ;
      TamperOneBit: begin
        w = $urandom_range(0, n_words - 1);
        flip(w, random_field_bit(w));
      end
      TamperPadding: begin
        // a set bit at or above n in the last byte of the field
        b = 8 * ((last_bytes - 1) % 8) + 7 - $urandom_range(0, pad_bits - 1);
        flip(n_words - 1, b);
      end
      TamperFirst: flip(0, random_field_bit(0));
      TamperLast: flip(n_words - 1, random_field_bit(n_words - 1));
      TamperSeveral: begin
        for (int k = 0; k < 4; k++) begin
          w = $urandom_range(0, n_words - 1);
          flip(w, random_field_bit(w));
        end
      end
      TamperOutside: begin
        // only bytes outside the strobes differ, which is still a match
        for (int bb = 0; bb < 8; bb++) if (!rs[n_words-1][bb]) rw[n_words-1][8*bb] ^= 1'b1;
      end
      default: ;
    endcase
  endfunction

  // results of the figures
  int words_cycles[int];
  int words_draws[int];
  int select_cycles_seen = -1;
  int select_draws_seen = -1;
  int init_draws_seen = -1;
  int keyout_cycles_seen = -1;
  int matched = 0, mismatched = 0;

  // one decapsulation's worth: init, compare v then u, select, key out
  task automatic run_job(input int v_words, input int n_bits, input tamper_e v_kind,
                         input tamper_e u_kind, input logic [CtxW-1:0] job_ctx);
    logic [WordW-1:0] kp0[4], kp1[4], kb0[4], kb1[4];
    logic equal_v, equal_u, equal;
    int cycles, d0, u_bytes, pad_bits;
    logic [KeyW-1:0] k_expect, k_port;

    ctx = job_ctx;

    // init
    d0  = draws;
    run_cmd(CmpInit, cycles);
    if (init_draws_seen < 0) init_draws_seen = draws - d0;

    // v over its l/8 bytes
    make_words(8 * v_words, 0);
    tamper(v_kind, 0, 8 * v_words);
    equal_v = words_equal();
    feed_words = 1'b1;
    d0 = draws;
    run_cmd(CmpWords, cycles);
    feed_words = 1'b0;
    if (word_ptr != n_words) begin
      $error("v: %0d of %0d words taken", word_ptr, n_words);
      errors++;
    end
    if (gaps == 0) begin
      if (words_cycles.exists(n_words) && words_cycles[n_words] != cycles) begin
        $error("v: %0d cycles over %0d words, %0d before", cycles, n_words, words_cycles[n_words]);
        errors++;
      end
      words_cycles[n_words] = cycles;
    end
    words_draws[n_words] = draws - d0;

    // u over ceil(n/8) bytes, padding bits of the last byte included
    u_bytes = (n_bits + 7) / 8;
    pad_bits = 8 * u_bytes - n_bits;
    make_words(u_bytes, pad_bits);
    tamper(u_kind, pad_bits, u_bytes);
    equal_u = words_equal();
    feed_words = 1'b1;
    d0 = draws;
    run_cmd(CmpWords, cycles);
    feed_words = 1'b0;
    if (word_ptr != n_words) begin
      $error("u: %0d of %0d words taken", word_ptr, n_words);
      errors++;
    end
    if (gaps == 0) begin
      if (words_cycles.exists(n_words) && words_cycles[n_words] != cycles) begin
        $error("u: %0d cycles over %0d words, %0d before", cycles, n_words, words_cycles[n_words]);
        errors++;
      end
      words_cycles[n_words] = cycles;
    end
    words_draws[n_words] = draws - d0;
    equal = equal_v && equal_u;
    if (equal) matched++;
    else mismatched++;

    // select between K' and K_bar
    for (int w = 0; w < 4; w++) begin
      logic [WordW-1:0] a, b;
      a = {$urandom(), $urandom()};
      b = {$urandom(), $urandom()};
      kp0[w] = {$urandom(), $urandom()};
      kp1[w] = kp0[w] ^ a;
      kb0[w] = {$urandom(), $urandom()};
      kb1[w] = kb0[w] ^ b;
      sw0[w] = kp0[w];
      sw1[w] = kp1[w];
      sw0[w+4] = kb0[w];
      sw1[w+4] = kb1[w];
      k_expect[WordW*w+:WordW] = equal ? a : b;
    end
    n_scr = 8;
    feed_scr = 1'b1;
    d0 = draws;
    run_cmd(CmpSelect, cycles);
    feed_scr = 1'b0;
    if (gaps == 0) begin
      if (select_cycles_seen >= 0 && select_cycles_seen != cycles) begin
        $error("select: %0d cycles, %0d before (equal %0b)", cycles, select_cycles_seen, equal);
        errors++;
      end
      select_cycles_seen = cycles;
    end
    select_draws_seen = draws - d0;
    if (out_count != 4 || scr_ptr != 8) begin
      $error("select: %0d words out, %0d taken", out_count, scr_ptr);
      errors++;
    end
    for (int w = 0; w < 4; w++) begin
      if ((got0[w] ^ got1[w]) != k_expect[WordW*w+:WordW]) begin
        $error("select word %0d: %h, expected %h (equal %0b)", w, got0[w] ^ got1[w],
               k_expect[WordW*w+:WordW], equal);
        errors++;
      end
      // the chosen key leaves masked afresh, never in the clear
      if (got0[w] == k_expect[WordW*w+:WordW] || got0[w] == kp0[w] || got0[w] == kb0[w]) begin
        $error("select word %0d: share 0 not remasked", w);
        errors++;
      end
    end

    // key out: the selected shares come back from the scratch
    for (int w = 0; w < 4; w++) begin
      sw0[w] = got0[w];
      sw1[w] = got1[w];
    end
    n_scr = 4;
    feed_scr = 1'b1;
    run_cmd(CmpKeyOut, cycles);
    feed_scr = 1'b0;
    if (gaps == 0) begin
      if (keyout_cycles_seen >= 0 && keyout_cycles_seen != cycles) begin
        $error("key out: %0d cycles, %0d before", cycles, keyout_cycles_seen);
        errors++;
      end
      keyout_cycles_seen = cycles;
    end
    if (beats != 2) begin
      $error("key out: %0d beats", beats);
      errors++;
    end else begin
      for (int w = 0; w < 4; w++) begin
        if (beat_data[0][WordW*w+:WordW] != got0[w] || beat_data[1][WordW*w+:WordW] != got1[w])
        begin
          $error("key beat word %0d differs from the shares given", w);
          errors++;
        end
      end
      k_port = beat_data[0] ^ beat_data[1];
      if (k_port != k_expect || beat_share[0] != 1'b0 || beat_share[1] != 1'b1
          || beat_ctx[0] != job_ctx || beat_ctx[1] != job_ctx || gap_cycles < 1
          || (gaps == 0 && gap_cycles != 1)) begin
        $error("key port: key %h expected %h, shares %0b %0b, ctx %0d %0d of %0d, gap %0d", k_port,
               k_expect, beat_share[0], beat_share[1], beat_ctx[0], beat_ctx[1], job_ctx,
               gap_cycles);
        errors++;
      end
    end

    // job end
    clear_unit();
  endtask

  // abort in the key-out command: before share 0 is taken, or after it and before share 1; by the
  // clear alone, or by the enable's fall and the clear with the returning enable
  task automatic abort_in_key_out(input int after_share0, input int by_enable);
    int t;
    ctx = CtxW'($urandom());
    for (int w = 0; w < 4; w++) begin
      sw0[w] = {$urandom(), $urandom()};
      sw1[w] = {$urandom(), $urandom()};
    end
    n_scr = 4;
    feed_scr = 1'b1;
    force key_ready = 1'b0;
    @(negedge clk);
    cmd.mode = CmpKeyOut;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t = 0;
    while (!key_valid && t < 100) begin
      @(negedge clk);
      t++;
    end
    if (after_share0 != 0) begin
      force key_ready = 1'b1;
      while (beats == 0 && t < 100) begin
        @(negedge clk);
        t++;
      end
      force key_ready = 1'b0;
      while (!(key_valid && key_share) && t < 100) begin
        @(negedge clk);
        t++;
      end
      if (!key_valid || !key_share) begin
        $error("abort: share 1 not offered");
        errors++;
      end
    end
    repeat ($urandom_range(0, 3)) @(negedge clk);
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
    @(negedge clk);
    clear = 1'b0;
    feed_scr = 1'b0;
    repeat (8) begin
      if (key_valid || key_data != '0) begin
        $error("abort: key port not dropped");
        errors++;
      end
      @(negedge clk);
    end
    release key_ready;
    if (beats != after_share0) begin
      $error("abort: %0d beats taken, expected %0d", beats, after_share0);
      errors++;
    end
  endtask

  // reset with a beat on the port
  task automatic reset_in_key_out();
    int t;
    ctx = CtxW'($urandom());
    for (int w = 0; w < 4; w++) begin
      sw0[w] = {$urandom(), $urandom()};
      sw1[w] = {$urandom(), $urandom()};
    end
    n_scr = 4;
    feed_scr = 1'b1;
    force key_ready = 1'b0;
    @(negedge clk);
    cmd.mode = CmpKeyOut;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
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
  endtask

  // abort in the middle of a compare, then the unit must start clean
  task automatic abort_in_words();
    int t;
    make_words(8 * 40, 0);
    feed_words = 1'b1;
    @(negedge clk);
    cmd.mode = CmpWords;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t = 0;
    while (word_ptr < 10 && t < 1000) begin
      @(negedge clk);
      t++;
    end
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    feed_words = 1'b0;
  endtask

  // abort in the select, with K' held in the unit
  task automatic abort_in_select();
    int t;
    for (int w = 0; w < 8; w++) begin
      sw0[w] = {$urandom(), $urandom()};
      sw1[w] = {$urandom(), $urandom()};
    end
    n_scr = 8;
    feed_scr = 1'b1;
    @(negedge clk);
    cmd.mode = CmpSelect;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t = 0;
    while (scr_ptr < 5 && t < 1000) begin
      @(negedge clk);
      t++;
    end
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    feed_scr = 1'b0;
  endtask

  initial begin
    int cases;
    if (!$value$plusargs("gaps=%d", gaps)) gaps = 0;
    if (!$value$plusargs("cases=%d", cases)) cases = 24;
    param = '0;
    cmd = '{mode: CmpInit};
    rst_n = 1'b0;
    en_on = 1'b1;
    clear = 1'b0;
    start = 1'b0;
    ctx = '0;
    feed_words = 1'b0;
    feed_scr = 1'b0;
    n_words = 0;
    n_scr = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // the same sizes with every kind of tampering, so cycle counts can be compared
    for (int k = 0; k <= int'(TamperOutside); k++) begin
      run_job(6, 1001, TamperNone, tamper_e'(k), CtxW'(k));
      run_job(6, 1001, tamper_e'(k == int'(TamperPadding) ? 0 : k), TamperNone, CtxW'(k + 7));
    end

    // the smallest parameter set's sizes: l = 17,664 and n = 17,669
    run_job(276, 17669, TamperNone, TamperNone, 4'd3);
    run_job(276, 17669, TamperNone, TamperPadding, 4'd3);
    run_job(276, 17669, TamperLast, TamperNone, 4'd3);

    // random sizes and kinds
    for (int c = 0; c < cases; c++) begin
      int v_words, n_bits;
      tamper_e v_kind, u_kind;
      v_words = 2 * $urandom_range(1, 20);
      n_bits  = (c % 5 == 0) ? $urandom_range(9, 63) : $urandom_range(65, 2000);
      if (n_bits % 8 == 0) n_bits++;
      v_kind = (c % 3 == 0) ? tamper_e'($urandom_range(0, 6)) : TamperNone;
      if (v_kind == TamperPadding) v_kind = TamperOneBit;
      u_kind = (c % 3 == 1) ? tamper_e'($urandom_range(0, 6)) : TamperNone;
      run_job(v_words, n_bits, v_kind, u_kind, CtxW'($urandom()));
    end

    // aborts and resets in the middle, each followed by a clean job
    abort_in_key_out(0, 0);
    run_job(4, 300, TamperNone, TamperNone, 4'd9);
    abort_in_key_out(1, 0);
    run_job(4, 300, TamperFirst, TamperNone, 4'd10);
    abort_in_key_out(0, 1);
    run_job(4, 300, TamperNone, TamperNone, 4'd15);
    abort_in_key_out(1, 1);
    run_job(4, 300, TamperNone, TamperOneBit, 4'd1);
    abort_in_words();
    run_job(4, 300, TamperNone, TamperNone, 4'd11);
    abort_in_select();
    run_job(4, 300, TamperSeveral, TamperNone, 4'd14);
    reset_in_key_out();
    run_job(4, 300, TamperNone, TamperLast, 4'd12);
    run_job(4, 300, TamperNone, TamperNone, 4'd13);

    if (matched == 0 || mismatched == 0) begin
      $error("outcomes not both covered: %0d matched, %0d mismatched", matched, mismatched);
      errors++;
    end

    if (errors == 0) begin
      $display("figures: init %0d draws, 276 words %0d cycles %0d draws", init_draws_seen,
               words_cycles.exists(276) ? words_cycles[276] : -1, words_draws[276]);
      $display("figures: select %0d cycles %0d draws, key out %0d cycles", select_cycles_seen,
               select_draws_seen, keyout_cycles_seen);
      $display("PASS tb_cmp gaps=%0d: %0d matched, %0d mismatched jobs", gaps, matched, mismatched);
    end else begin
      $display("FAIL tb_cmp: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(10 * 2000000);
    $error("global time-out");
    $finish;
  end

endmodule
