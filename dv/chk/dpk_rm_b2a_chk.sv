module dpk_rm_b2a_chk #(
    parameter int unsigned Width = 15
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic             clear_i,
    input logic [Width-1:0] pick0_s1,
    input logic [Width-1:0] pick0_s2,
    input logic [Width-1:0] mask_s1,
    input logic [Width-1:0] mask_s2,
    input logic [Width-1:0] mask_s3,
    input logic [Width-1:0] select0_s3,
    input logic [Width-1:0] offer_s3,
    input logic [Width-1:0] arith0_o,
    input logic [Width-1:0] arith1_o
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

  lane_zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> reset_seen_q || {
      pick0_s1, pick0_s2, mask_s1, mask_s2, mask_s3, select0_s3, offer_s3, arith0_o, arith1_o
  } == '0);

  lane_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && !clear_i |=> reset_seen_q || $stable(
      {pick0_s1, pick0_s2, mask_s1, mask_s2, mask_s3, select0_s3, offer_s3, arith0_o, arith1_o}
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_rm_b2a dpk_rm_b2a_chk #(.Width(Width)) u_b2a_chk (.*);
