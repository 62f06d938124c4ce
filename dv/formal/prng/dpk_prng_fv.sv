module dpk_prng_fv
  import dpk_pkg::*;
  import dpk_prng_pkg::*;
#(
    parameter bit Progress = 1'b0
) (
    input logic                      clk_i,
    input logic                      en_in,
    input logic                      clear_in,
    input logic          [      7:0] cutoff_in,
    input logic          [     15:0] reseed_limit_in,
    input logic                      entropy_valid_in,
    input logic          [WordW-1:0] entropy_data_in,
    input logic                      reseed_in,
    input logic                      seq_boundary_in,
    input logic                      mul_boundary_in,
    input logic                      keccak_want_in,
    input logic                      keccak_draw_in,
    input logic                      samp_draw_in,
    input logic                      mul_want_in,
    input logic                      mul_draw_in,
    input logic                      rm_draw_in,
    input logic                      draw_start_in,
    input dpk_draw_cmd_t             draw_cmd_in,
    input logic                      draw_ready_in,
    input logic          [     10:0] watch_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic entropy_ready, seq_ready, seq_err;
  logic [RandKeccakW-1:0] keccak_rand;
  logic [RandSampW-1:0] samp_rand;
  logic [RandMulW-1:0] mul_rand;
  logic [RandSampW-1:0] rm_rand;
  logic keccak_valid, samp_valid, mul_valid, rm_valid;
  dpk_strm_t draw_strm0, draw_strm1;

  dpk_prng u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .seq_prng_en_i        (en_in),
      .seq_prng_clear_i     (clear_in),
      .cfg_cutoff_i         (cutoff_in),
      .cfg_reseed_limit_i   (reseed_limit_in),
      .entropy_valid_i      (entropy_valid_in),
      .entropy_data_i       (entropy_data_in),
      .entropy_ready_o      (entropy_ready),
      .seq_prng_reseed_i    (reseed_in),
      .prng_seq_ready_o     (seq_ready),
      .prng_seq_err_o       (seq_err),
      .seq_prng_boundary_i  (seq_boundary_in),
      .mul_prng_boundary_i  (mul_boundary_in),
      .prng_keccak_rand_o   (keccak_rand),
      .prng_keccak_valid_o  (keccak_valid),
      .keccak_prng_draw_i   (keccak_draw_in),
      .keccak_prng_want_i   (keccak_want_in),
      .prng_samp_rand_o     (samp_rand),
      .prng_samp_valid_o    (samp_valid),
      .samp_prng_draw_i     (samp_draw_in),
      .prng_mul_rand_o      (mul_rand),
      .prng_mul_valid_o     (mul_valid),
      .mul_prng_draw_i      (mul_draw_in),
      .mul_prng_want_i      (mul_want_in),
      .prng_rm_rand_o       (rm_rand),
      .prng_rm_valid_o      (rm_valid),
      .rm_prng_draw_i       (rm_draw_in),
      .seq_prng_draw_start_i(draw_start_in),
      .seq_prng_draw_cmd_i  (draw_cmd_in),
      .prng_draw_strm0_o    (draw_strm0),
      .prng_draw_strm1_o    (draw_strm1),
      .draw_prng_ready_i    (draw_ready_in)
  );

  // one watched bit of the step, fixed for the whole run
  logic [10:0] watch_q;

  always @(posedge clk_i) begin
    if (!rst_ni) watch_q <= watch_in;
  end

  always @(*) begin
    if (rst_ni) assume (32'(watch_q) < PrngStepW);
  end

  // the decoder draws alone, as the sequencer guarantees
  logic any_draw, open, valid;

  assign open = keccak_valid;
  assign valid = samp_valid;
  assign any_draw = keccak_draw_in || samp_draw_in || mul_draw_in;

  always @(*) begin
    if (rst_ni && rm_valid && rm_draw_in) assume (!any_draw);
  end

  // decoder windows taken in the current step
  logic [RmWinW-1:0] win_q;
  logic rm_last;

  assign rm_last = (win_q == RmWinW'(RmWindows - 1));

  // consumers whose window holds the watched bit, and where the decoder's window holds it
  logic in_keccak, in_samp, in_mul, in_win0, in_win1, in_win2, in_rm;
  logic [2:0] takers;
  int unsigned rm_pos;

  assign in_keccak = (32'(watch_q) >= RandKeccakLsb) && (32'(watch_q) < RandKeccakLsb + RandKeccakW);
  assign in_samp = (32'(watch_q) >= RandSampLsb) && (32'(watch_q) < RandSampLsb + RandSampW);
  assign in_mul = (32'(watch_q) >= RandMulLsb) && (32'(watch_q) < RandMulLsb + RandMulW);
  assign in_win0 = (32'(watch_q) >= RandKeccakLsb) && (32'(watch_q) < RandKeccakLsb + RandRmW);
  assign in_win1 = ((32'(watch_q) >= RandKeccakLsb + RandRmW)
      && (32'(watch_q) < RandKeccakLsb + RandKeccakW)) || (32'(watch_q) >= RandMulLsb);
  assign in_win2 = (32'(watch_q) >= RandSampLsb) && (32'(watch_q) < RandSampLsb + RandRmW);
  assign in_rm = (win_q == 2'd0) ? in_win0 : (win_q == 2'd1) ? in_win1 : in_win2;

  always @(*) begin
    if (win_q == 2'd0) rm_pos = 32'(watch_q) - RandKeccakLsb;
    else if (win_q == 2'd1) begin
      if (32'(watch_q) >= RandMulLsb) rm_pos = 32'(watch_q) - RandMulLsb + RandRmW - RandRmHighW;
      else rm_pos = 32'(watch_q) - RandKeccakLsb - RandRmW;
    end else rm_pos = 32'(watch_q) - RandSampLsb;
  end

  assign takers = 3'(keccak_draw_in && open && in_keccak) + 3'(samp_draw_in && valid && in_samp)
      + 3'(mul_draw_in && open && in_mul) + 3'(rm_draw_in && rm_valid && in_rm);

  // watched bit taken within the current step
  logic taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
      win_q <= '0;
    end else if (u_dut.flop_en.core) begin
      taken_q <= 1'b0;
      win_q <= '0;
    end else begin
      if (takers != '0) taken_q <= 1'b1;
      if (rm_valid && rm_draw_in) win_q <= win_q + 1'b1;
    end
  end

  logic field_draw, rm_draw, want_end;

  assign field_draw = (open && (keccak_draw_in || mul_draw_in)) || (valid && samp_draw_in);
  assign rm_draw = rm_valid && rm_draw_in;

  // a keccak or mul want while the running unit's decoder holds part of a step
  assign want_end = valid && (win_q != '0) && (keccak_want_in || mul_want_in);

  // offer and draw of the previous cycle
  logic offered_q, drawn_q;
  logic [RandKeccakW-1:0] keccak_rand_q;
  logic [RandSampW-1:0] samp_rand_q, rm_rand_q;
  logic [RandMulW-1:0] mul_rand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
      drawn_q <= 1'b0;
      keccak_rand_q <= '0;
      samp_rand_q <= '0;
      mul_rand_q <= '0;
      rm_rand_q <= '0;
    end else begin
      offered_q <= valid;
      drawn_q <= any_draw || rm_draw_in || want_end;
      keccak_rand_q <= keccak_rand;
      samp_rand_q <= samp_rand;
      mul_rand_q <= mul_rand;
      rm_rand_q <= rm_rand;
    end
  end

  logic want_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) want_end_q <= 1'b0;
    else want_end_q <= want_end;
  end

  always @(posedge clk_i) begin
    if (rst_ni && !Progress) begin
      // each bit of a step goes to at most one consumer, once, and is that bit of the step
      assert (takers <= 3'd1);
      if (takers != '0) assert (!taken_q);
      if (open) begin
        if (in_keccak) assert (keccak_rand[32'(watch_q)-RandKeccakLsb] == u_dut.step_out[watch_q]);
        if (in_mul) assert (mul_rand[32'(watch_q)-RandMulLsb] == u_dut.step_out[watch_q]);
      end
      if (valid && in_samp) assert (samp_rand[32'(watch_q)-RandSampLsb] == u_dut.step_out[watch_q]);
      if (rm_valid && in_rm) assert (rm_rand[rm_pos] == u_dut.step_out[watch_q]);

      // the keccak and mul fields are offered only before the decoder's first window of a step,
      // the sampling field and the decoder's window whenever the unit runs, and zeros where
      // nothing is offered
      assert (mul_valid == open && rm_valid == valid);
      assert (open == (valid && win_q == '0));
      if (!open) assert (keccak_rand == '0 && mul_rand == '0);
      if (!valid) assert (samp_rand == '0);
      if (!rm_valid) assert (rm_rand == '0);
      assert (rm_rand[RandSampW-1:RandRmW] == '0);

      // a draw from an open offer steps, except the decoder's first two windows, a want that ends
      // a held step steps, and nothing else steps the unit
      if (field_draw || (rm_draw && rm_last) || want_end) assert (u_dut.step);
      if (rm_draw && !rm_last && !want_end) assert (!u_dut.step);
      if (u_dut.step_draw) assert (field_draw || (rm_draw && rm_last) || want_end);

      // an open offer waits unchanged until it is drawn or a want ends its step
      if (offered_q && !drawn_q && valid) begin
        assert (keccak_rand == keccak_rand_q && samp_rand == samp_rand_q && mul_rand == mul_rand_q
                && rm_rand == rm_rand_q);
      end
    end
  end

  // a want that ends a held step is met in the next cycle, unless a reseed has started or the
  // unit is cleared, disabled or failed
  always @(posedge clk_i) begin
    if (rst_ni && Progress && want_end_q) begin
      assert (u_dut.rm_win_q == '0);
      if (en_in && !clear_in && !seq_err && u_dut.mode_q != PrngSeed) begin
        assert (keccak_valid && mul_valid);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // auxiliary invariants for the induction
      assert (win_q == u_dut.rm_win_q);
      assert (win_q < RmWinW'(RmWindows));
      assert (taken_q == (((win_q != '0) && in_win0) || ((win_q == 2'd2) && in_win1)));
      if (u_dut.rm_win_q != '0) assert (u_dut.mode_q == PrngRun);
    end
  end

  // two consumers draw from one step, an offer waits, the decoder takes all three windows of a
  // step, a draw of the sampling field or a want ends a step the decoder holds, and the next step
  // is drawn right after a want
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (open && keccak_draw_in && mul_draw_in);
      cover (offered_q && !drawn_q && valid);
      cover (rm_draw && rm_last && in_win2);
      cover (valid && (win_q != '0) && samp_draw_in && in_samp);
      cover (want_end && (win_q == 2'd1) && keccak_want_in && !mul_want_in);
      cover (want_end && (win_q == 2'd2) && mul_want_in && !keccak_want_in);
      cover (want_end_q && keccak_valid && keccak_draw_in);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{entropy_ready, seq_ready, seq_err, draw_strm0, draw_strm1};

endmodule
