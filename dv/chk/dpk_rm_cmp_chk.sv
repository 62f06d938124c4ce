module dpk_rm_cmp_chk
  import dpk_rm_pkg::*;
#(
    parameter int unsigned Level = 0,
    parameter int unsigned LiveW = live_width(Level)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic             clear_i,
    input logic             pair_q,
    input logic [LiveW-1:0] left0_q,
    input logic [LiveW-1:0] left1_q,
    input logic             out_valid_o,
    input logic [ RecW-1:0] out_rec0_o,
    input logic [ RecW-1:0] out_rec1_o
);

  /* verilator lint_off SYNCASYNCNET */

  level_zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> {
      pair_q, left0_q, left1_q, out_valid_o, out_rec0_o, out_rec1_o
  } == '0);

  level_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && !clear_i |=> $stable(
      {pair_q, left0_q, left1_q, out_valid_o, out_rec0_o, out_rec1_o}
  ));

  // a winner record carries only the bits decided at its level
  out_width_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_rec0_o >> (LiveW + 1)) == '0 && (out_rec1_o >> (LiveW + 1)) == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_rm_cmp dpk_rm_cmp_chk #(.Level(Level)) u_cmp_chk (.*);
