module dpk_p2_chk #(
    parameter int unsigned Width = 16
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic             clear_i,
    input logic             result_valid_q,
    input logic [Width-1:0] result0_q,
    input logic [Width-1:0] result1_q,
    input logic             sa0_valid_q,
    input logic [Width-1:0] sa0_q,
    input logic             hold_valid_q,
    input logic [Width-1:0] hold_share0_q,
    input logic [Width-1:0] hold_share1_q,
    input logic [Width-1:0] hold_sa1_q
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  // unmasking inputs hold one conversion or zero
  result_zero_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !result_valid_q |-> (result0_q == '0) && (result1_q == '0));

  result_returns_to_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_q && en_i |=> reset_seen_q || !result_valid_q && (result0_q == '0) && (result1_q == '0));

  // the unmasking register alternates with zero
  sa0_zero_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sa0_valid_q |-> (sa0_q == '0));

  sa0_returns_to_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sa0_valid_q && en_i |=> reset_seen_q || !sa0_valid_q && (sa0_q == '0));

  // the request hold register carries one request or zero, and each request for one cycle only
  hold_zero_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hold_valid_q |-> (hold_share0_q == '0) && (hold_share1_q == '0) && (hold_sa1_q == '0));

  hold_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_q && en_i && !clear_i |=> reset_seen_q || !hold_valid_q);

  // a held conversion stays the same conversion
  result_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && !clear_i |=> reset_seen_q || $stable(
      result0_q
  ) && $stable(
      result1_q
  ) && $stable(
      sa0_q
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_conv_submodn dpk_p2_chk #(.Width(Width)) u_p2_chk (.*);
