module dpk_handshake_chk #(
    parameter int unsigned Width = 64
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [Width-1:0] data_i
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

  valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> reset_seen_q || valid_i);

  data_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> reset_seen_q || $stable(
      data_i
  ));

  valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));

  data_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(data_i));

  /* verilator lint_on SYNCASYNCNET */

endmodule
