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

  lane_zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> {
      pick0_s1, pick0_s2, mask_s1, mask_s2, mask_s3, select0_s3, offer_s3, arith0_o, arith1_o
  } == '0);

  lane_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && !clear_i |=> $stable(
      {pick0_s1, pick0_s2, mask_s1, mask_s2, mask_s3, select0_s3, offer_s3, arith0_o, arith1_o}
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_rm_b2a dpk_rm_b2a_chk #(.Width(Width)) u_b2a_chk (.*);
