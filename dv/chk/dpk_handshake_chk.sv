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

  valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> valid_i);

  data_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> $stable(data_i));

  valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));

  data_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(data_i));

  /* verilator lint_on SYNCASYNCNET */

endmodule
