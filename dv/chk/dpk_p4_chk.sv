module dpk_p4_chk
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               seq_mul_en_i,
    input logic                               seq_mul_clear_i,
    input logic                               seq_mul_start_i,
    input logic                               mul_prng_draw_o,
    input logic                               ctrl_advance,
    input logic [    MaxLanes-1:0]            ctrl_lane,
    input logic [RandMulMaskW-1:0]            prng_mask_word,
    input logic [    MaxLanes-1:0][WordW-1:0] mask_branch_word,
    input logic [       WordW-1:0]            mask_wr_word,
    input logic [   MaskWords-1:0]            shift_en
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  logic clear;
  logic [MaskWords-1:0][WordW-1:0] drawn_q;
  logic [MaskWords-1:0] fresh_q;
  int unsigned job_draws_q;
  logic shift;
  logic [1:0][WordW-1:0] combined_q;
  logic [WordW-1:0] combined;
  logic [MaskWords-1:0] active_words;

  assign clear = seq_mul_en_i && seq_mul_clear_i;

  always_comb begin
    combined = '0;
    for (int r = 0; r < MaxLanes; r++) begin
      if (ctrl_lane[r]) combined = combined ^ drawn_q[2*r];
    end
    for (int k = 0; k < MaskWords; k++) active_words[k] = ctrl_lane[(k+1)/2];
  end

  // the first words drawn in a job fill the register, after that only advances move it
  assign shift = ctrl_advance || (mul_prng_draw_o && (job_draws_q < MaskWords));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_draws_q <= 0;
    end else if (clear || (seq_mul_en_i && seq_mul_start_i)) begin
      job_draws_q <= 0;
    end else if (mul_prng_draw_o && job_draws_q < MaskWords) begin
      job_draws_q <= job_draws_q + 1;
    end
  end

  // words taken so far, newest first, and whether they were drawn in the running job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drawn_q <= '0;
      fresh_q <= '0;
    end else if (clear) begin
      drawn_q <= '0;
      fresh_q <= '0;
    end else begin
      if (shift) drawn_q <= {drawn_q[MaskWords-2:0], prng_mask_word};
      if (seq_mul_en_i && seq_mul_start_i) fresh_q <= '0;
      else if (shift) fresh_q <= {fresh_q[MaskWords-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      combined_q <= '0;
    end else if (clear) begin
      combined_q <= '0;
    end else if (ctrl_advance) begin
      combined_q <= {combined_q[0], combined};
    end
  end

  // branch r takes the word of the advance 2r steps earlier, and no tap reads a word of an
  // earlier job or a cleared word
  for (genvar r = 0; r < MaxLanes; r++) begin : g_tap
    a_tap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_advance && ctrl_lane[r] |-> mask_branch_word[r] == drawn_q[2*r]);
    a_tap_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_advance && ctrl_lane[r] |-> fresh_q[2*r]);
    a_tap_dark :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ctrl_lane[r] |-> mask_branch_word[r] == '0);
  end

  // share 1 receives the combined word, aligned with the branch outputs
  a_combined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_advance |-> mask_wr_word == combined_q[1]);

  // the shift register moves on exactly those cycles, each one a draw
  a_shift_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shift && !clear |-> shift_en == active_words);
  a_shift_only_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shift && !clear |-> shift_en == '0);
  a_shift_draws :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift |-> mul_prng_draw_o);

endmodule
