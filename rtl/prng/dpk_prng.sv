module dpk_prng
  import dpk_pkg::*;
  import dpk_prng_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            seq_prng_en_i,
    input  logic                            seq_prng_clear_i,
    input  logic          [            7:0] cfg_cutoff_i,
    input  logic          [           15:0] cfg_reseed_limit_i,
    input  logic                            entropy_valid_i,
    input  logic          [      WordW-1:0] entropy_data_i,
    output logic                            entropy_ready_o,
    input  logic                            seq_prng_reseed_i,
    output logic                            prng_seq_ready_o,
    output logic                            prng_seq_err_o,
    output logic          [ PrngCountW-1:0] prng_seq_left_o,
    input  logic                            seq_prng_boundary_i,
    input  logic                            mul_prng_boundary_i,
    output logic          [RandKeccakW-1:0] prng_keccak_rand_o,
    output logic                            prng_keccak_valid_o,
    input  logic                            keccak_prng_draw_i,
    input  logic                            keccak_prng_want_i,
    output logic          [  RandSampW-1:0] prng_samp_rand_o,
    output logic                            prng_samp_valid_o,
    input  logic                            samp_prng_draw_i,
    output logic          [   RandMulW-1:0] prng_mul_rand_o,
    output logic                            prng_mul_valid_o,
    input  logic                            mul_prng_draw_i,
    input  logic                            mul_prng_want_i,
    output logic          [  RandSampW-1:0] prng_rm_rand_o,
    output logic                            prng_rm_valid_o,
    input  logic                            rm_prng_draw_i,
    input  logic                            seq_prng_draw_start_i,
    input  dpk_draw_cmd_t                   seq_prng_draw_cmd_i,
    output dpk_strm_t                       prng_draw_strm0_o,
    output dpk_strm_t                       prng_draw_strm1_o,
    input  logic                            draw_prng_ready_i
);

  prng_mode_e mode_d, mode_q;
  logic [PhaseW-1:0] phase_d, phase_q;
  logic [SeedCountW-1:0] seed_count_d, seed_count_q;
  logic [StepCountW-1:0] step_count_d, step_count_q;
  logic due_d, due_q;
  logic pending_d, pending_q;
  logic [RmWinW-1:0] rm_win_d, rm_win_q;
  logic [WordW-1:0] capture_d, capture_q;
  logic capture_full_d, capture_full_q;
  logic err_d, err_q;
  // the enable vector is only read by the bound checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  prng_flop_en_t flop_en;
  /* verilator lint_on UNUSEDSIGNAL */

  logic clear, live;
  logic fields_valid, fields_open, rm_draw, rm_last, held_end, step_draw, step_warm, step;
  logic phase_last;
  logic seed_trigger, seed_start;
  logic entropy_take, word_ok;
  logic seed_word, seed_last;
  logic draw_take, draw_word, draw_fill, draw_flop_en;
  logic health_fail;
  logic [PrngInstances-1:0][WordsPerInstance-1:0] core_word_en;
  logic [PrngInstances-1:0][PrngRateW-1:0] core_rate;
  logic [PrngStepW-1:0] step_out;
  logic [RandRmW-1:0] rm_window;

  assign clear = seq_prng_en_i && seq_prng_clear_i;
  assign live = seq_prng_en_i && !seq_prng_clear_i && !err_q;

  // consumers. The decoder takes a step in three windows, and its third window, from the sampling
  // field, steps the unit. Once it holds part of a step, the keccak and mul fields are withheld and
  // the step ends at a draw of the sampling field or at a keccak or mul want. Its remaining windows
  // are dropped, so no bit of the step is offered twice, and the next step is offered in the
  // following cycle whatever order the microcode runs the units in.
  assign fields_valid = live && (mode_q == PrngRun);
  assign fields_open = fields_valid && (rm_win_q == '0);
  assign rm_draw = fields_valid && rm_prng_draw_i;
  assign rm_last = rm_win_q == RmWinW'(RmWindows - 1);
  assign held_end = fields_valid && (rm_win_q != '0) && (keccak_prng_want_i || mul_prng_want_i);
  assign step_draw = (fields_open && (keccak_prng_draw_i || mul_prng_draw_i)) ||
      (fields_valid && (samp_prng_draw_i || (rm_prng_draw_i && rm_last))) || held_end;
  assign step_warm = live && (mode_q == PrngWarm);
  assign step = step_draw || step_warm;
  assign phase_last = (phase_q == PhaseW'(Phases - 1));

  // reseed requests
  assign seed_trigger = live &&
      (seq_prng_reseed_i || (due_q && (seq_prng_boundary_i || mul_prng_boundary_i)));
  assign seed_start = (seed_trigger || (live && pending_q)) && !draw_fill;

  // entropy capture, emptied the cycle after every word
  assign entropy_ready_o = live && !capture_full_q && ((mode_q == PrngSeed) || draw_fill);
  assign entropy_take = entropy_valid_i && entropy_ready_o;
  assign word_ok = live && capture_full_q && !health_fail;
  assign seed_word = word_ok && (mode_q == PrngSeed);
  assign seed_last = seed_word && (seed_count_q == SeedCountW'(PrngSeedWords - 1));
  assign draw_take = entropy_take && (mode_q != PrngSeed);
  assign draw_word = word_ok && (mode_q != PrngSeed) && draw_fill;

  always_comb begin
    capture_d = '0;
    capture_full_d = 1'b0;
    if (entropy_take) begin
      capture_d = entropy_data_i;
      capture_full_d = 1'b1;
    end
  end

  // mode, phase and seed count
  always_comb begin
    mode_d = mode_q;
    phase_d = phase_q;
    seed_count_d = seed_count_q;
    if (clear) begin
      mode_d = PrngIdle;
      phase_d = '0;
      seed_count_d = '0;
    end else if (seed_start) begin
      mode_d = PrngSeed;
      phase_d = '0;
      seed_count_d = '0;
    end else if (seed_word) begin
      seed_count_d = seed_count_q + 1'b1;
      if (seed_last) begin
        mode_d = PrngWarm;
        seed_count_d = '0;
      end
    end else if (step) begin
      phase_d = phase_last ? '0 : phase_q + 1'b1;
      // warm-up ends after five steps, one full 20-round permutation since the seed
      if (step_warm && phase_last) mode_d = PrngRun;
    end
  end

  // steps since the last reseed
  always_comb begin
    step_count_d = step_count_q;
    due_d = due_q;
    if (clear || seed_start) begin
      step_count_d = '0;
      due_d = 1'b0;
    end else if (step_draw) begin
      step_count_d = step_count_q + 1'b1;
      due_d = (cfg_reseed_limit_i != '0) && (step_count_d >= cfg_reseed_limit_i);
    end
  end

  // steps left before the limit, all ones while reseeding within a job is off
  always_comb begin
    prng_seq_left_o = '1;
    if (cfg_reseed_limit_i != '0) begin
      prng_seq_left_o = '0;
      if (!due_q && (step_count_q < cfg_reseed_limit_i))
        prng_seq_left_o = cfg_reseed_limit_i - step_count_q;
    end
  end

  always_comb begin
    rm_win_d = rm_win_q;
    if (clear || seed_start || step_draw) rm_win_d = '0;
    else if (rm_draw) rm_win_d = rm_win_q + 1'b1;
  end

  always_comb begin
    pending_d = pending_q;
    if (clear || seed_start) pending_d = 1'b0;
    else if (seed_trigger) pending_d = 1'b1;
  end

  assign err_d = !clear;

  // flop enables
  always_comb begin
    flop_en = '0;
    flop_en.core = clear || seed_start || seed_word || step;
    flop_en.mode = clear || seed_start || seed_last || (step_warm && phase_last);
    flop_en.phase = clear || seed_start || step;
    flop_en.seed_count = clear || seed_start || seed_word;
    flop_en.step_count = clear || seed_start || (step_draw && !due_q);
    flop_en.due = flop_en.step_count;
    flop_en.pending = clear || seed_start || (seed_trigger && !pending_q);
    flop_en.rm_win = clear || seed_start || rm_draw || (step_draw && (rm_win_q != '0));
    flop_en.capture = clear || entropy_take || (seq_prng_en_i && capture_full_q);
    flop_en.health = clear || (live && capture_full_q);
    flop_en.err = clear || (live && health_fail);
    flop_en.draw = draw_flop_en;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mode_q <= PrngIdle;
    else if (flop_en.mode) mode_q <= mode_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= '0;
    else if (flop_en.phase) phase_q <= phase_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seed_count_q <= '0;
    else if (flop_en.seed_count) seed_count_q <= seed_count_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) step_count_q <= '0;
    else if (flop_en.step_count) step_count_q <= step_count_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) due_q <= 1'b0;
    else if (flop_en.due) due_q <= due_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_q <= 1'b0;
    else if (flop_en.pending) pending_q <= pending_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rm_win_q <= '0;
    else if (flop_en.rm_win) rm_win_q <= rm_win_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
      capture_full_q <= 1'b0;
    end else if (flop_en.capture) begin
      capture_q <= capture_d;
      capture_full_q <= capture_full_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) err_q <= 1'b0;
    else if (flop_en.err) err_q <= err_d;
  end

  // repetition count on every accepted word
  dpk_prng_health u_health (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_health_clear_i  (clear),
      .ctrl_health_word_i   (live && capture_full_q),
      .capture_health_word_i(capture_q),
      .cfg_cutoff_i         (cfg_cutoff_i),
      .health_ctrl_fail_o   (health_fail)
  );

  // keccak-p[400] instances
  always_comb begin
    core_word_en = '0;
    if (seed_word)
      core_word_en[seed_count_q[SeedCountW-1:WordSelW]][seed_count_q[WordSelW-1:0]] = 1'b1;
  end

  for (genvar i = 0; i < PrngInstances; i++) begin : g_core
    dpk_prng_core #(
        .Instance(i)
    ) u_core (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .ctrl_core_clear_i  (clear),
        .ctrl_core_base_i   (seed_start),
        .ctrl_core_word_en_i(core_word_en[i]),
        .capture_core_word_i(capture_q),
        .ctrl_core_step_i   (step),
        .ctrl_core_phase_i  (phase_q),
        .core_out_rate_o    (core_rate[i])
    );
  end

  // fields, zero unless offered
  assign step_out = fields_valid ? core_rate : '0;
  assign prng_keccak_rand_o = fields_open ? step_out[RandKeccakLsb+:RandKeccakW] : '0;
  assign prng_samp_rand_o = step_out[RandSampLsb+:RandSampW];
  assign prng_mul_rand_o = fields_open ? step_out[RandMulLsb+:RandMulW] : '0;
  assign prng_keccak_valid_o = fields_open;
  assign prng_samp_valid_o = fields_valid;
  assign prng_mul_valid_o = fields_open;

  // the decoder's windows, in the low bits of its field
  always_comb begin
    case (rm_win_q)
      2'd0: rm_window = step_out[RandKeccakLsb+:RandRmW];
      2'd1:
      rm_window = {
        step_out[RandMulLsb+:RandRmHighW], step_out[RandKeccakLsb+RandRmW+:RandRmW-RandRmHighW]
      };
      default: rm_window = step_out[RandSampLsb+:RandRmW];
    endcase
  end

  assign prng_rm_rand_o   = RandSampW'(rm_window);
  assign prng_rm_valid_o  = fields_valid;

  assign prng_seq_ready_o = fields_valid;
  assign prng_seq_err_o   = err_q;

  // entropy draw for secrets and the salt
  dpk_prng_draw u_draw (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_draw_en_i       (live),
      .ctrl_draw_clear_i    (clear),
      .seq_prng_draw_start_i(seq_prng_draw_start_i),
      .seq_prng_draw_cmd_i  (seq_prng_draw_cmd_i),
      .ctrl_draw_take_i     (draw_take),
      .ctrl_draw_word_en_i  (draw_word),
      .capture_draw_word_i  (capture_q),
      .draw_ctrl_fill_o     (draw_fill),
      .draw_ctrl_flop_en_o  (draw_flop_en),
      .prng_draw_strm0_o    (prng_draw_strm0_o),
      .prng_draw_strm1_o    (prng_draw_strm1_o),
      .draw_prng_ready_i    (draw_prng_ready_i)
  );

endmodule
