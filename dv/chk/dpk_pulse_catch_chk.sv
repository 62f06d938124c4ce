module dpk_pulse_catch_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic sync_rst_ni,
    input logic pulse_i,
    input logic caught_q,
    input logic level_o
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // a pulse is held by the time it ends, whether or not an edge fell inside it
  always @(negedge pulse_i) begin
    if (rst_ni) pulse_held_a : assert (caught_q);
  end

  caught_reset_a :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !caught_q);

  // the flop is cleared only after the synchronizer has passed it on
  caught_until_seen_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(caught_q) |-> $past(level_o));

  // A held pulse reaches the output two edges later, and nothing else raises it. The edge that
  // releases the synchronizer's reset still finds it in reset, so that edge starts no check.
  caught_seen_a :
  assert property (@(posedge clk_i) disable iff (!sync_rst_ni)
      sync_rst_ni && caught_q |-> ##2 level_o);

  level_from_caught_a :
  assert property (@(posedge clk_i) disable iff (!sync_rst_ni) $rose(
      level_o
  ) |-> $past(
      caught_q, 2
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_pulse_catch dpk_pulse_catch_chk u_pulse_catch_chk (.*);
