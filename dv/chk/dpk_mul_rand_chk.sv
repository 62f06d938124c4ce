module dpk_mul_rand_chk
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   seq_mul_en_i,
    input logic                   seq_mul_clear_i,
    input logic                   prng_mul_valid_i,
    input logic                   mul_prng_draw_o,
    input logic                   ctrl_advance,
    input logic                   sampler_take,
    input logic                   conv_window,
    input logic                   hiding_take,
    input logic                   select_take,
    input logic [RandMulAuxW-1:0] mul_conv_submodn_rand_o,
    input logic                   mask_take
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  int unsigned mask_bits;
  int unsigned aux_bits;
  longint unsigned drawn_total;
  int unsigned peak;

  assign mask_bits = mask_take ? RandMulMaskW : 0;
  assign aux_bits  = (sampler_take ? CandW : 0) + (conv_window ? RandMulAuxW : 0)
                   + (hiding_take ? StepW + JitterW : 0) + (select_take ? RandMulAuxW : 0);

  // bits taken per cycle
  a_bits_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_bits + aux_bits <= RandMulW);
  a_taken_drawn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mask_take || sampler_take || (conv_window && prng_mul_valid_i)) && seq_mul_en_i
    && !seq_mul_clear_i |-> mul_prng_draw_o);

  // auxiliary bits go to one consumer at a time
  a_aux_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({sampler_take, conv_window, hiding_take, select_take}));
  a_hiding_drawn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hiding_take || select_take) && !seq_mul_clear_i |-> mul_prng_draw_o && seq_mul_en_i);
  a_aux_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !conv_window |-> mul_conv_submodn_rand_o == '0);

  // a mask word enters the shift register only when drawn, and nothing else takes it
  a_mask_on_draw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mask_take && !seq_mul_clear_i |-> mul_prng_draw_o && seq_mul_en_i);
  a_advance_takes_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_advance && !seq_mul_clear_i |-> mask_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drawn_total <= 0;
      peak <= 0;
    end else if (mul_prng_draw_o) begin
      drawn_total <= drawn_total + 64'(mask_bits) + 64'(aux_bits);
      if (mask_bits + aux_bits > peak) peak <= mask_bits + aux_bits;
    end
  end

  final
    $display("multiplier randomness: %0d bits taken, at most %0d in one cycle", drawn_total, peak);

endmodule
