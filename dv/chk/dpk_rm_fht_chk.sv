module dpk_rm_fht_chk
  import dpk_rm_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              en_i,
    input logic              clear_i,
    input logic [ArithW-1:0] sum_q  [CodeBits],
    input logic [ArithW-1:0] fht_q  [CodeBits],
    input logic [ArithW-1:0] out_q
);

  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  logic [CodeBits*ArithW-1:0] sum_flat, fht_flat;

  always_comb begin
    for (int j = 0; j < CodeBits; j++) begin
      sum_flat[j*ArithW+:ArithW] = sum_q[j];
      fht_flat[j*ArithW+:ArithW] = fht_q[j];
    end
  end

  bank_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && !clear_i |=> reset_seen_q || $stable(
      sum_flat
  ) && $stable(
      fht_flat
  ) && $stable(
      out_q
  ));

  bank_zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> reset_seen_q || sum_flat == '0 && fht_flat == '0 && out_q == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_rm_fht dpk_rm_fht_chk u_fht_chk (.*);
