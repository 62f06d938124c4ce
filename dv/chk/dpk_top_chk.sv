module dpk_top_chk
  import dpk_pkg::*;
(
    input logic clk_i,
    input logic rst_n,
    input logic samp_prng_draw,
    input logic rm_prng_draw,
    input logic rs_prng_draw,
    input logic cmp_prng_draw
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // the sampling field goes to one unit per draw, even while the decoder units run together
  logic [3:0] samp_field_draws;
  assign samp_field_draws = {samp_prng_draw, rm_prng_draw, rs_prng_draw, cmp_prng_draw};

  samp_field_one_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(samp_field_draws));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_top dpk_top_chk u_top_chk (.*);

// the comparator's key beats run with its enable held, which its formal proof assumes
module dpk_top_key_chk
  import dpk_cmp_pkg::*;
(
    input logic           clk_i,
    input logic           rst_n,
    input logic           cmp_en,
    input dpk_cmp_state_e cmp_state
);

  /* verilator lint_off SYNCASYNCNET */

  key_enable_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      cmp_state inside {StKeyOut0, StKeyGap, StKeyOut1} |-> cmp_en);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_top dpk_top_key_chk u_top_key_chk (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .cmp_en   (seq_all_unit_en[dpk_pkg::UnitCmp]),
    .cmp_state(u_cmp.state_q)
);
