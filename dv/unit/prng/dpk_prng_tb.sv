module dpk_prng_tb;
  import dpk_pkg::*;
  import dpk_prng_pkg::*;

  localparam int unsigned VectorSets = 4;
  localparam int unsigned VectorSteps = 12;
  localparam int unsigned FieldW = RandMulLsb + RandMulW;
  localparam int unsigned TakenDepth = 4096;
  localparam int unsigned Timeout = 4000;
  localparam int unsigned DrawSpan = 2 * DrawMaxWords + 1;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  logic en, clear;
  logic [7:0] cutoff;
  logic [15:0] limit;
  bit ent_valid;
  bit [WordW-1:0] ent_data;
  logic ent_ready;
  logic reseed, ready, err, seq_boundary, mul_boundary;
  logic [PrngCountW-1:0] left;
  logic [RandKeccakW-1:0] keccak_rand;
  logic [RandSampW-1:0] samp_rand;
  logic [RandMulW-1:0] mul_rand;
  logic keccak_valid, samp_valid, mul_valid;
  logic keccak_want, samp_want, mul_want;
  logic [RandSampW-1:0] rm_rand;
  logic rm_valid, rm_want, rm_draw;
  logic keccak_draw, samp_draw, mul_draw, any_draw;
  logic draw_start;
  dpk_draw_cmd_t draw_cmd;
  dpk_strm_t strm0, strm1;
  logic strm_ready;

  // consumers draw only while their field is valid
  assign keccak_draw = keccak_want && keccak_valid;
  assign samp_draw = samp_want && samp_valid;
  assign rm_draw = rm_want && rm_valid;
  assign mul_draw = mul_want && mul_valid;
  assign any_draw = keccak_draw || samp_draw || mul_draw;

  dpk_prng dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .seq_prng_en_i        (en),
      .seq_prng_clear_i     (clear),
      .cfg_cutoff_i         (cutoff),
      .cfg_reseed_limit_i   (limit),
      .entropy_valid_i      (ent_valid),
      .entropy_data_i       (ent_data),
      .entropy_ready_o      (ent_ready),
      .seq_prng_reseed_i    (reseed),
      .prng_seq_ready_o     (ready),
      .prng_seq_err_o       (err),
      .prng_seq_left_o      (left),
      .seq_prng_boundary_i  (seq_boundary),
      .mul_prng_boundary_i  (mul_boundary),
      .prng_keccak_rand_o   (keccak_rand),
      .prng_keccak_valid_o  (keccak_valid),
      .keccak_prng_draw_i   (keccak_draw),
      .keccak_prng_want_i   (keccak_want),
      .prng_samp_rand_o     (samp_rand),
      .prng_samp_valid_o    (samp_valid),
      .samp_prng_draw_i     (samp_draw),
      .prng_mul_rand_o      (mul_rand),
      .prng_mul_valid_o     (mul_valid),
      .mul_prng_draw_i      (mul_draw),
      .mul_prng_want_i      (mul_want),
      .prng_rm_rand_o       (rm_rand),
      .prng_rm_valid_o      (rm_valid),
      .rm_prng_draw_i       (rm_draw),
      .seq_prng_draw_start_i(draw_start),
      .seq_prng_draw_cmd_i  (draw_cmd),
      .prng_draw_strm0_o    (strm0),
      .prng_draw_strm1_o    (strm1),
      .draw_prng_ready_i    (strm_ready)
  );

  int unsigned errors;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // draw slot gates that load the capture bus in this cycle
  logic [DrawMaxWords-1:0] slot_load0, slot_load1;
  for (genvar j = 0; j < DrawMaxWords; j++) begin : g_slot_probe
    assign slot_load0[j] = dut.u_draw.g_slot[j].u_share0.open_q
        && !dut.u_draw.g_slot[j].u_share0.wipe_q;
    assign slot_load1[j] = dut.u_draw.g_slot[j].u_share1.open_q
        && !dut.u_draw.g_slot[j].u_share1.wipe_q;
  end

  // entropy source, holds a word until it is taken
  logic [WordW-1:0] source_q[$];
  logic [WordW-1:0] taken_word[TakenDepth];
  longint unsigned taken_cycle[TakenDepth];
  int unsigned handshakes;
  int unsigned draw_taken;
  int unsigned stall_pct;

  always @(posedge clk) begin
    if (ent_valid && ent_ready) begin
      taken_word[handshakes%TakenDepth] <= ent_data;
      taken_cycle[handshakes%TakenDepth] <= cycle;
      handshakes <= handshakes + 1;
    end
    // words of a draw, from the cycle its start is sampled
    if (draw_start) draw_taken <= 0;
    else if (ent_valid && ent_ready && dut.mode_q != PrngSeed) draw_taken <= draw_taken + 1;
    if (!ent_valid || ent_ready) begin
      if (source_q.size() != 0 && $urandom_range(99) >= stall_pct) begin
        ent_valid <= 1'b1;
        ent_data  <= source_q.pop_front();
      end else begin
        ent_valid <= 1'b0;
        ent_data  <= '0;
      end
    end
  end

  // field monitor against the model's step outputs
  logic [PrngStepW-1:0] expected_step[VectorSets*VectorSteps];
  logic [WordW-1:0] seed_word[VectorSets*PrngSeedWords];
  int check_set;
  int unsigned step_index;
  int unsigned steps_compared;
  int unsigned field_errors;

  // the decoder takes a step in three windows, two from the keccak field and the bits from the mul
  // field up, then the low part of the sampling field; a draw of the sampling field, or a keccak or
  // mul want, ends a step that the decoder holds
  int unsigned rm_win;
  int unsigned rm_compared;

  function automatic logic [RandSampW-1:0] rm_window(input logic [PrngStepW-1:0] step,
                                                      input int unsigned win);
    case (win)
      0: return RandSampW'(step[RandKeccakLsb+:RandRmW]);
      1:
      return RandSampW'({
        step[RandMulLsb+:RandRmHighW], step[RandKeccakLsb+RandRmW+:RandRmW-RandRmHighW]
      });
      default: return RandSampW'(step[RandSampLsb+:RandRmW]);
    endcase
  endfunction

  always @(posedge clk) begin
    if (reseed) begin
      rm_win <= 0;
    end else if (rm_valid && check_set >= 0 && step_index < VectorSteps) begin
      if (rm_rand !== rm_window(expected_step[check_set*VectorSteps+step_index], rm_win)) begin
        $error("set %0d step %0d: decoder window %0d differs from the model", check_set,
               step_index, rm_win);
        field_errors <= field_errors + 1;
      end
      if (!keccak_valid && samp_rand !==
          expected_step[check_set*VectorSteps+step_index][RandSampLsb+:RandSampW]) begin
        $error("set %0d step %0d: sampling field beside window %0d differs from the model",
               check_set, step_index, rm_win);
        field_errors <= field_errors + 1;
      end
      if (rm_draw) rm_compared <= rm_compared + 1;
      if ((rm_draw && rm_win == RmWindows - 1)
          || (!keccak_valid && (samp_draw || keccak_want || mul_want))) begin
        rm_win <= 0;
        step_index <= step_index + 1;
      end else if (rm_draw) begin
        rm_win <= rm_win + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (reseed) begin
      step_index <= 0;
    end else if (keccak_valid && check_set >= 0 && step_index < VectorSteps) begin
      if ({mul_rand, samp_rand, keccak_rand} !==
          expected_step[check_set*VectorSteps+step_index][FieldW-1:0]) begin
        $error("set %0d step %0d: fields differ from the model", check_set, step_index);
        field_errors <= field_errors + 1;
      end
      if (any_draw) begin
        step_index <= step_index + 1;
        steps_compared <= steps_compared + 1;
      end
    end
  end

  // capture register empties after every word
  bit capture_was_full;
  int unsigned capture_errors;

  always @(posedge clk) begin
    capture_was_full <= dut.capture_full_q;
    if (capture_was_full && (dut.capture_q != '0)) begin
      $error("capture register not cleared between words");
      capture_errors <= capture_errors + 1;
    end
    if (!dut.capture_full_q && (dut.u_health.previous != '0)) begin
      $error("health comparator input not zero between words");
      capture_errors <= capture_errors + 1;
    end
  end

  function automatic void fail(input string message);
    $error("%s", message);
    errors++;
  endfunction

  // the main process drives and samples just after each rising edge
  task automatic tick(input int unsigned count = 1);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic int unsigned pending_words();
    return source_q.size() + int'(ent_valid);
  endfunction

  function automatic logic [WordW-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit drawing();
    return (keccak_want && keccak_valid) || (samp_want && samp_valid) || (mul_want && mul_valid);
  endfunction

  // pulse reseed and wait for the fields, counting words taken
  task automatic run_reseed(output int unsigned took);
    int unsigned start;
    int unsigned waited;
    tick();
    reseed = 1'b1;
    start  = handshakes;
    tick();
    reseed = 1'b0;
    waited = 0;
    while (!ready && !err && waited < Timeout) begin
      if (keccak_valid || samp_valid || mul_valid) fail("field valid while reseeding");
      tick();
      waited++;
    end
    if (waited >= Timeout) fail("reseed did not finish");
    took = handshakes - start;
  endtask

  task automatic reseed_random();
    int unsigned took;
    int unsigned fill;
    fill = PrngSeedWords - pending_words();
    repeat (fill) source_q.push_back(random_word());
    run_reseed(took);
    if (took != PrngSeedWords) fail($sformatf("reseed took %0d words", took));
  endtask

  task automatic pulse_clear();
    tick();
    clear = 1'b1;
    tick();
    clear = 1'b0;
  endtask

  task automatic set_wants(input logic keccak, input logic samp, input logic mul);
    keccak_want = keccak;
    samp_want   = samp;
    mul_want    = mul;
  endtask

  // draw a number of steps, counted as they happen
  task automatic draw_steps(input int unsigned steps, input bit random_pattern);
    int unsigned done;
    int unsigned waited;
    done   = 0;
    waited = 0;
    if (steps == 0) return;
    set_wants(1'b1, 1'b1, 1'b1);
    while (done < steps && waited < Timeout) begin
      if (drawing()) done++;
      tick();
      waited++;
      if (done == steps) set_wants(1'b0, 1'b0, 1'b0);
      else if (random_pattern) begin
        set_wants(1'($urandom_range(1)), 1'($urandom_range(1)), 1'($urandom_range(1)));
      end
    end
    if (done != steps) fail("draws stalled");
  endtask

  // decoder draws against the model, three windows a step, with pauses that hold a step and draws
  // of the sampling field that end it
  task automatic test_rm_vectors();
    int unsigned took;
    int unsigned waited;
    int unsigned compared_before;
    int unsigned pauses;
    int unsigned samp_ends;
    compared_before = rm_compared;
    pauses = 0;
    samp_ends = 0;
    for (int w = 0; w < PrngSeedWords; w++) source_q.push_back(seed_word[w]);
    check_set = -1;
    run_reseed(took);
    check_set = 0;
    waited = 0;
    while (step_index < VectorSteps && waited < Timeout) begin
      rm_want = 1'($urandom_range(99) < 70);
      samp_want = !rm_want && 1'($urandom_range(99) < 15);
      // the random mix may leave no sampling draw inside a held step, so the second half of the
      // run forces one
      if (samp_ends == 0 && dut.rm_win_q != '0 && step_index >= VectorSteps / 2) begin
        rm_want = 1'b0;
        samp_want = 1'b1;
      end
      if (dut.rm_win_q != '0 && !rm_want && !samp_want) pauses++;
      if (dut.rm_win_q != '0 && samp_want && samp_valid) samp_ends++;
      if (dut.rm_win_q != '0 && (keccak_valid || mul_valid))
        fail("keccak or mul field offered while the decoder holds a step");
      if (!samp_valid) fail("sampling field withheld while the decoder draws");
      tick();
      waited++;
    end
    rm_want = 1'b0;
    samp_want = 1'b0;
    tick(2);
    check_set = -1;
    if (dut.rm_win_q != '0) fail("decoder holds a step after its last window");
    if (waited >= Timeout) fail("decoder draws stalled");
    if (pauses == 0) fail("no pause while the decoder holds a step");
    if (samp_ends == 0) fail("no draw of the sampling field ended a step the decoder holds");
    if (rm_compared - compared_before < VectorSteps)
      fail($sformatf("%0d decoder draws compared over %0d steps", rm_compared - compared_before,
                     VectorSteps));
  endtask

  // keccak and mul wants against the model's second set
  localparam int unsigned WantSet = 1;

  function automatic logic [PrngStepW-1:0] want_step(input int unsigned index);
    return expected_step[WantSet*VectorSteps+index];
  endfunction

  task automatic rm_windows(input int unsigned count);
    rm_want = 1'b1;
    repeat (count) begin
      if (!rm_valid) fail("decoder window not offered");
      tick();
    end
    rm_want = 1'b0;
  endtask

  // every field and the decoder's first window of a fresh step
  function automatic bit offers_step(input logic [PrngStepW-1:0] step);
    return keccak_valid && mul_valid && samp_valid && rm_valid
        && keccak_rand === step[RandKeccakLsb+:RandKeccakW]
        && mul_rand === step[RandMulLsb+:RandMulW]
        && samp_rand === step[RandSampLsb+:RandSampW] && rm_rand === rm_window(step, 0);
  endfunction

  // the decoder takes one or two windows of a step, then a keccak or mul want ends it; with hold
  // the want stays high and draws the next step at once
  task automatic want_case(input int unsigned index, input int unsigned windows, input bit keccak,
                           input bit mul, input bit hold);
    logic [PrngCountW-1:0] left_before;
    string consumer, name;
    consumer = mul ? (keccak ? "keccak and mul" : "mul") : "keccak";
    name = $sformatf("%0s want after decoder window %0d", consumer, windows);
    if (step_index != index || !offers_step(want_step(index))) begin
      fail($sformatf("%0s: step %0d not offered at the start", name, index));
    end
    rm_windows(windows);
    if (dut.rm_win_q != RmWinW'(windows)) fail($sformatf("%0s: windows not held", name));
    if (keccak_valid || mul_valid) fail($sformatf("%0s: field offered beside a held step", name));
    left_before = left;

    keccak_want = keccak;
    mul_want = mul;
    tick();
    if (!(keccak ? keccak_valid : mul_valid)) fail($sformatf("%0s: no valid within a cycle", name));
    if (!offers_step(want_step(index + 1))) begin
      fail($sformatf("%0s: step %0d not offered after the want", name, index + 1));
    end
    if (dut.rm_win_q != '0) fail($sformatf("%0s: decoder windows kept", name));

    if (!hold) begin
      set_wants(1'b0, 1'b0, 1'b0);
      tick(2);
      if (left != left_before - 1'b1) begin
        fail($sformatf("%0s: ended step counted %0d times", name, left_before - left));
      end
      if (!offers_step(want_step(index + 1))) fail($sformatf("%0s: offer moved", name));
      keccak_want = keccak;
      mul_want = mul;
    end
    tick();
    set_wants(1'b0, 1'b0, 1'b0);
    tick(2);
    if (left != left_before - 2'd2) begin
      fail($sformatf("%0s: %0d steps counted for the end and a draw", name, left_before - left));
    end
    if (step_index != index + 2 || !offers_step(want_step(index + 2))) begin
      fail($sformatf("%0s: step %0d not offered after the draw", name, index + 2));
    end
  endtask

  // a decoder pause with no other want holds the step and its offers
  task automatic pause_case(input int unsigned index, input int unsigned cycles);
    logic [PrngCountW-1:0] left_before;
    logic [ PrngStepW-1:0] held;
    held = want_step(index);
    rm_windows(1);
    left_before = left;
    repeat (cycles) begin
      tick();
      if (dut.rm_win_q != 2'd1 || keccak_valid || mul_valid || !samp_valid || !rm_valid) begin
        fail("decoder pause did not hold the step");
      end
      if (rm_rand !== rm_window(held, 1) || samp_rand !== held[RandSampLsb+:RandSampW]) begin
        fail("offer moved in a decoder pause");
      end
      if (left != left_before) fail("step counted in a decoder pause");
    end
    rm_windows(2);
    tick();
    if (left != left_before - 1'b1) fail("decoder step after a pause not counted once");
    if (step_index != index + 1 || !offers_step(want_step(index + 1))) begin
      fail($sformatf("step %0d not offered after the decoder's pause", index + 1));
    end
  endtask

  task automatic test_want_vectors();
    int unsigned took;
    limit = 16'd1000;
    for (int w = 0; w < PrngSeedWords; w++) source_q.push_back(seed_word[WantSet*PrngSeedWords+w]);
    check_set = -1;
    run_reseed(took);
    check_set = WantSet;
    tick();
    want_case(0, 1, 1'b1, 1'b0, 1'b0);
    want_case(2, 2, 1'b1, 1'b0, 1'b0);
    want_case(4, 1, 1'b0, 1'b1, 1'b0);
    want_case(6, 2, 1'b0, 1'b1, 1'b0);
    pause_case(8, 20);
    want_case(9, 1, 1'b1, 1'b1, 1'b1);
    check_set = -1;
    limit = '0;
  endtask

  // an ended step counts once towards the limit
  task automatic test_want_due();
    limit = 16'd4;
    reseed_random();
    draw_steps(2, 1'b0);
    rm_windows(1);
    mul_want = 1'b1;
    tick();
    mul_want = 1'b0;
    tick();
    if (dut.due_q) fail("step ended by the mul want counted twice");
    rm_windows(2);
    keccak_want = 1'b1;
    tick();
    keccak_want = 1'b0;
    tick();
    if (!dut.due_q) fail("step ended by the keccak want not counted");
    reseed_random();
    limit = '0;
  endtask

  // reset and the first cycle after it
  task automatic test_reset();
    int unsigned took;
    int unsigned waited;
    source_q.push_back(random_word());
    tick(10);
    if (handshakes != 0) fail("entropy word taken in reset");
    if (ent_ready) fail("entropy ready in reset");
    repeat (PrngSeedWords - 1) source_q.push_back(random_word());
    rst_n  = 1'b1;
    reseed = 1'b1;
    tick();
    reseed = 1'b0;
    waited = 0;
    while (!ready && waited < Timeout) begin
      tick();
      waited++;
    end
    took = handshakes;
    if (took != PrngSeedWords) fail($sformatf("first reseed took %0d words", took));
  endtask

  // seeded outputs against the model, random draw patterns
  task automatic test_vectors();
    int unsigned took;
    int unsigned start;
    int unsigned compared_before;
    compared_before = steps_compared;
    stall_pct = 30;
    for (int set = 0; set < VectorSets; set++) begin
      if (pending_words() != 0) fail("entropy source not drained");
      for (int w = 0; w < PrngSeedWords; w++) source_q.push_back(seed_word[set*PrngSeedWords+w]);
      check_set = -1;
      start = handshakes;
      run_reseed(took);
      check_set = set;
      if (took != PrngSeedWords) fail($sformatf("set %0d reseed took %0d words", set, took));
      for (int w = 0; w < PrngSeedWords; w++) begin
        if (taken_word[(start+w)%TakenDepth] != seed_word[set*PrngSeedWords+w]) begin
          fail($sformatf("set %0d seed word %0d taken out of order", set, w));
        end
      end
      draw_steps(VectorSteps, 1'b1);
      tick($urandom_range(3));
    end
    tick(2);
    check_set = -1;
    stall_pct = 0;
    if (steps_compared - compared_before != VectorSets * VectorSteps) begin
      fail($sformatf("compared %0d steps", steps_compared - compared_before));
    end
  endtask

  // nothing moves without a draw
  task automatic test_idle();
    logic [FieldW-1:0] held;
    int unsigned start;
    repeat (6) source_q.push_back(random_word());
    tick(2);
    start = handshakes;
    held  = {mul_rand, samp_rand, keccak_rand};
    for (int i = 0; i < 2000; i++) begin
      seq_boundary = 1'($urandom_range(7) == 0);
      mul_boundary = 1'($urandom_range(7) == 0);
      tick();
      if (dut.flop_en != '0) fail("flop enabled while idle");
      if (dut.g_core[0].u_core.state_en || dut.g_core[5].u_core.state_en) fail("core enabled");
      if ({mul_rand, samp_rand, keccak_rand} != held) fail("fields changed while idle");
      if (!keccak_valid) fail("fields dropped while idle");
    end
    seq_boundary = 1'b0;
    mul_boundary = 1'b0;
    tick();
    if (handshakes != start) fail("entropy taken while idle");
  endtask

  // a due reseed waits for a boundary
  task automatic test_due_reseed(input bit use_mul);
    int unsigned start;
    int unsigned waited;
    longint unsigned pulse_cycle;
    limit = 16'd6;
    reseed_random();
    draw_steps(5, 1'b0);
    if (dut.due_q) fail("reseed due before the limit");
    draw_steps(1, 1'b0);
    if (!dut.due_q) fail("reseed not due at the limit");
    repeat (40) source_q.push_back(random_word());
    start = handshakes;
    draw_steps(10, 1'b1);
    tick(20);
    if (!keccak_valid) fail("output stopped before the boundary");
    if (handshakes != start) fail("reseed word taken before the boundary");
    if (use_mul) mul_boundary = 1'b1;
    else seq_boundary = 1'b1;
    pulse_cycle = cycle;
    tick();
    mul_boundary = 1'b0;
    seq_boundary = 1'b0;
    if (keccak_valid) fail("valid high while the reseed runs");
    waited = 0;
    while (!ready && waited < Timeout) begin
      tick();
      waited++;
    end
    if (handshakes - start != PrngSeedWords) begin
      fail($sformatf("due reseed took %0d words", handshakes - start));
    end
    if (taken_cycle[start%TakenDepth] != pulse_cycle + 1) begin
      fail($sformatf(
           "first reseed word %0d cycles after the boundary",
           taken_cycle[start%TakenDepth] - pulse_cycle
           ));
    end
    if (dut.due_q) fail("due not cleared by the reseed");
    source_q.delete();
    reseed_random();
    limit = '0;
  endtask

  task automatic test_no_limit();
    limit = '0;
    reseed_random();
    draw_steps(300, 1'b0);
    if (dut.due_q) fail("reseed due with limit zero");
  endtask

  // repetition count on entropy words
  task automatic health_case(input logic [7:0] cut, input int unsigned run, input bit expect_fail);
    logic [WordW-1:0] same;
    int unsigned took;
    pulse_clear();
    cutoff = cut;
    same   = random_word();
    source_q.push_back(random_word());
    repeat (run) source_q.push_back(same);
    repeat (PrngSeedWords - 1 - run) source_q.push_back(random_word());
    run_reseed(took);
    if (expect_fail) begin
      if (!err) fail($sformatf("cutoff %0d missed a run of %0d", cut, run));
      if (took != run + 1) fail($sformatf("health failure after %0d words", took));
      repeat (50) begin
        tick();
        if (!err) fail("health error not sticky");
        if (ent_ready || keccak_valid || ready) fail("supplying after a health failure");
      end
      pulse_clear();
      if (err) fail("clear left the health error");
      source_q.delete();
      if (ent_valid) reseed_random();
    end else begin
      if (err) fail($sformatf("cutoff %0d failed a run of %0d", cut, run));
      if (took != PrngSeedWords) fail($sformatf("reseed took %0d words", took));
    end
  endtask

  // every neighbour in a secret draw is compared, the spacer word between the shares included
  task automatic health_pair_case(input int unsigned words, input int unsigned first,
                                  input bit expect_fail);
    logic [WordW-1:0] w[DrawSpan];
    int unsigned waited;
    pulse_clear();
    cutoff = 8'd2;
    reseed_random();
    for (int i = 0; i < DrawSpan; i++) w[i] = random_word();
    if (expect_fail) w[first+1] = w[first];
    for (int i = 0; i <= 2 * words; i++) source_q.push_back(w[i]);
    tick();
    draw_start = 1'b1;
    draw_cmd   = '{words: 3'(words), secret: 1'b1};
    tick();
    draw_start = 1'b0;
    if (expect_fail) begin
      waited = 0;
      while (!err && waited < Timeout) begin
        tick();
        waited++;
      end
      if (!err) fail($sformatf("repeat of words %0d and %0d missed", first, first + 1));
      if (strm0.valid) fail("draw beat after a health failure");
      pulse_clear();
      source_q.delete();
      if (ent_valid) reseed_random();
    end else begin
      collect_draw(words, 1'b1, w);
      if (err) fail($sformatf("a %0d-word draw without a repeat failed the health test", words));
    end
  endtask

  task automatic test_health();
    health_case(8'd4, 3, 1'b0);
    health_case(8'd4, 4, 1'b1);
    health_case(8'd16, 15, 1'b0);
    health_case(8'd16, 16, 1'b1);
    health_case(8'd0, 1, 1'b0);
    health_case(8'd0, 2, 1'b1);
    health_case(8'd1, 2, 1'b1);
    health_case(8'd2, 2, 1'b1);
    health_pair_case(1, 0, 1'b0);
    health_pair_case(1, 0, 1'b1);
    health_pair_case(1, 1, 1'b1);
    health_pair_case(2, 1, 1'b1);
    health_pair_case(2, 2, 1'b1);
    health_pair_case(4, 3, 1'b1);
    health_pair_case(4, 4, 1'b1);
    health_pair_case(4, 6, 1'b1);
    health_pair_case(4, 0, 1'b0);
    cutoff = 8'd16;
    pulse_clear();
  endtask

  // entropy draw, share j from words j and N + 1 + j
  task automatic collect_draw(input int unsigned words, input bit secret,
                              input logic [WordW-1:0] w[DrawSpan]);
    int unsigned beats, waited, captured;
    beats = 0;
    waited = 0;
    while (beats < words && waited < Timeout) begin
      strm_ready = 1'($urandom_range(99) < 60);
      set_wants(1'($urandom_range(1)), 1'($urandom_range(1)), 1'($urandom_range(1)));
      // slot j holds word j until one cycle after its beat
      for (int j = 0; j < DrawMaxWords; j++) begin
        logic [WordW-1:0] slot0, slot1;
        slot0 = dut.u_draw.share0_q[j];
        slot1 = dut.u_draw.share1_q[j];
        if (slot0 != '0 && !(j < words && slot0 == w[j])) begin
          fail("share-0 buffer holds a word that is not share 0");
        end
        if (slot1 != '0 && !(secret && j < words && slot1 == w[words+1+j])) begin
          fail("share-1 buffer holds a word that is not share 1");
        end
      end
      if (dut.capture_full_q && dut.mode_q != PrngSeed) begin
        if (secret && captured > words && captured <= 2 * words) begin
          for (int k = 0; k < words; k++) begin
            if (dut.u_health.previous == w[k]) begin
              fail("health comparator sees both share domains of a secret");
            end
          end
        end
        captured++;
      end
      // an open slot gate sees its own word or zero on the capture bus
      for (int j = 0; j < DrawMaxWords; j++) begin
        logic own0, own1;
        own0  = (dut.capture_q == '0) || (j < words && dut.capture_q == w[j]);
        own1  = (dut.capture_q == '0) || (secret && j < words && dut.capture_q == w[words+1+j]);
        if ((slot_load0[j] && !own0) || (slot_load1[j] && !own1)) fail("slot gate open on another word");
      end
      if (strm0.valid && strm_ready) begin
        if (strm0.data != w[beats]) fail($sformatf("draw %0d share 0 word %0d", words, beats));
        if (strm1.data != (secret ? w[words+1+beats] : '0)) begin
          fail($sformatf("draw %0d share 1 word %0d", words, beats));
        end
        if (strm0.last != (beats == words - 1)) fail("draw last flag");
        if (strm0.strb != '1 || strm1.strb != '1) fail("draw strobes");
        if (!strm1.valid || strm1.last != strm0.last) fail("draw streams out of lockstep");
        beats++;
      end
      tick();
      waited++;
    end
    strm_ready = 1'b0;
    set_wants(1'b0, 1'b0, 1'b0);
    if (beats != words) fail("draw stalled");
    tick(2);
    if (strm0.valid) fail("extra draw beat");
  endtask

  task automatic draw_case(input int unsigned words, input bit secret);
    logic [WordW-1:0] w[DrawSpan];
    int unsigned total;
    total = secret ? 2 * words + 1 : words;
    for (int i = 0; i < DrawSpan; i++) w[i] = random_word();
    for (int i = 0; i < total; i++) source_q.push_back(w[i]);
    tick();
    draw_start = 1'b1;
    draw_cmd   = '{words: 3'(words), secret: secret};
    tick();
    draw_start = 1'b0;
    collect_draw(words, secret, w);
  endtask

  task automatic test_draw();
    reseed_random();
    for (int words = 1; words <= DrawMaxWords; words++) begin
      draw_case(words, 1'b1);
      draw_case(words, 1'b0);
    end
  endtask

  // a reseed and a draw that meet take the entropy words in a fixed order
  task automatic test_overlap();
    logic [WordW-1:0] seed[PrngSeedWords];
    logic [WordW-1:0] w[DrawSpan];
    int unsigned start, waited;
    reseed_random();
    for (int i = 0; i < PrngSeedWords; i++) seed[i] = random_word();
    for (int i = 0; i < DrawSpan; i++) w[i] = random_word();

    // reseed first, then the draw
    for (int i = 0; i < PrngSeedWords; i++) source_q.push_back(seed[i]);
    for (int i = 0; i < DrawSpan; i++) source_q.push_back(w[i]);
    start = handshakes;
    tick();
    reseed = 1'b1;
    draw_start = 1'b1;
    draw_cmd = '{words: 3'd4, secret: 1'b1};
    tick();
    reseed = 1'b0;
    draw_start = 1'b0;
    collect_draw(4, 1'b1, w);
    for (int i = 0; i < PrngSeedWords; i++) begin
      if (taken_word[(start+i)%TakenDepth] != seed[i]) fail("draw word taken before the seed");
    end
    waited = 0;
    while (!ready && waited < Timeout) begin
      tick();
      waited++;
    end

    // a due reseed that meets a draw waits for its last word
    limit = 16'd2;
    reseed_random();
    draw_steps(2, 1'b0);
    if (!dut.due_q) fail("reseed not due at the limit");
    for (int i = 0; i < DrawSpan; i++) w[i] = random_word();
    for (int i = 0; i < PrngSeedWords; i++) seed[i] = random_word();
    for (int i = 0; i < DrawSpan; i++) source_q.push_back(w[i]);
    for (int i = 0; i < PrngSeedWords; i++) source_q.push_back(seed[i]);
    stall_pct = 50;
    start = handshakes;
    tick();
    draw_start = 1'b1;
    draw_cmd   = '{words: 3'd4, secret: 1'b1};
    tick();
    draw_start = 1'b0;
    tick(3);
    if (!dut.draw_fill) fail("draw not filling at the boundary");
    mul_boundary = 1'b1;
    tick();
    mul_boundary = 1'b0;
    if (!keccak_valid) fail("output stopped while the reseed waits for the draw");
    collect_draw(4, 1'b1, w);
    waited = 0;
    while (!ready && waited < Timeout) begin
      tick();
      waited++;
    end
    if (handshakes - start != DrawSpan + PrngSeedWords) fail("draw and reseed word count");
    for (int i = 0; i < PrngSeedWords; i++) begin
      if (taken_word[(start+DrawSpan+i)%TakenDepth] != seed[i]) fail("seed word out of order");
    end
    if (dut.due_q || dut.pending_q) fail("held reseed not taken");
    stall_pct = 0;
    limit = '0;
  endtask

  // zeroize in one cycle, the draw slots in two
  task automatic test_clear();
    reseed_random();
    draw_steps(7, 1'b1);
    repeat (DrawMaxWords + 2) source_q.push_back(random_word());
    tick();
    draw_start = 1'b1;
    draw_cmd   = '{words: 3'd4, secret: 1'b1};
    tick();
    draw_start = 1'b0;
    while (pending_words() != 0) tick();
    tick(3);
    if (dut.u_draw.share1_q == '0) fail("draw buffers not filled before the clear");
    pulse_clear();
    if (dut.g_core[0].u_core.state_q != '0 || dut.g_core[1].u_core.state_q != '0 ||
        dut.g_core[2].u_core.state_q != '0 || dut.g_core[3].u_core.state_q != '0 ||
        dut.g_core[4].u_core.state_q != '0 || dut.g_core[5].u_core.state_q != '0) begin
      fail("instance state survived the clear");
    end
    if (dut.capture_q != '0) fail("capture survived the clear");
    // the draw slots clear one cycle later, behind their own gates
    tick();
    if (dut.u_draw.share0_q != '0 || dut.u_draw.share1_q != '0) begin
      fail("draw buffer survived the clear");
    end
    if (dut.u_health.last_q != '0 || dut.u_health.run_q != '0) fail("health state survived");
    if (dut.step_count_q != '0 || dut.phase_q != '0 || dut.mode_q != PrngIdle) begin
      fail("counters survived the clear");
    end
  endtask

  // a disabled unit holds everything
  task automatic test_disable();
    logic [FieldW-1:0] held;
    reseed_random();
    tick(2);
    held = {mul_rand, samp_rand, keccak_rand};
    repeat (4) source_q.push_back(random_word());
    en = 1'b0;
    set_wants(1'b1, 1'b1, 1'b1);
    repeat (100) begin
      tick();
      if (keccak_valid || ent_ready || ready) fail("disabled unit supplies");
      if (dut.flop_en != '0) fail("flop enabled while disabled");
    end
    set_wants(1'b0, 1'b0, 1'b0);
    en = 1'b1;
    tick(2);
    if ({mul_rand, samp_rand, keccak_rand} != held) fail("state moved while disabled");
    reseed_random();
  endtask

  initial begin
    string prefix;
    rst_n = 1'b1;
    check_set = -1;
    #1 rst_n = 1'b0;
    en = 1'b1;
    clear = 1'b0;
    cutoff = 8'd16;
    limit = '0;
    reseed = 1'b0;
    seq_boundary = 1'b0;
    mul_boundary = 1'b0;
    keccak_want = 1'b0;
    samp_want = 1'b0;
    mul_want = 1'b0;
    rm_want = 1'b0;
    draw_start = 1'b0;
    draw_cmd = '0;
    strm_ready = 1'b0;
    if (!$value$plusargs("vectors=%s", prefix)) $fatal(1, "no +vectors= prefix given");
    $readmemh({prefix, "_seed.hex"}, seed_word);
    $readmemh({prefix, "_step.hex"}, expected_step);
    if ($isunknown(
            seed_word[VectorSets*PrngSeedWords-1]
        ) || $isunknown(
            expected_step[VectorSets*VectorSteps-1]
        )) begin
      $fatal(1, "vector files incomplete");
    end

    test_reset();
    test_vectors();
    test_rm_vectors();
    test_want_vectors();
    test_idle();
    test_due_reseed(1'b1);
    test_due_reseed(1'b0);
    test_want_due();
    test_no_limit();
    test_health();
    test_draw();
    test_overlap();
    test_clear();
    test_disable();
    tick(5);

    errors += field_errors + capture_errors;
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("PASS dpk_prng: %0d model steps, %0d entropy words, %0d cycles", steps_compared,
             handshakes, cycle);
    $finish;
  end

endmodule
