module dpk_hpc3_chk #(
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic             clear_i,
    input logic [Width-1:0] a0_i,
    input logic [Width-1:0] a1_i,
    input logic [Width-1:0] b0_i,
    input logic [Width-1:0] b1_i,
    input logic [Width-1:0] inner0_q,
    input logic [Width-1:0] cross0_q,
    input logic [Width-1:0] blind0_q,
    input logic [Width-1:0] inner1_q,
    input logic [Width-1:0] cross1_q,
    input logic [Width-1:0] blind1_q,
    input logic [Width-1:0] q0_o,
    input logic [Width-1:0] q1_o
);

  logic hold, load;
  logic [  Width-1:0] product;
  logic [6*Width-1:0] registers;

  assign hold = !en_i && !clear_i;
  assign load = en_i && !clear_i;
  assign product = (a0_i ^ a1_i) & (b0_i ^ b1_i);
  assign registers = {inner0_q, cross0_q, blind0_q, inner1_q, cross1_q, blind1_q};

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

  register_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |=> reset_seen_q || $stable(
      registers
  ));

  // the outputs move only after a clock edge that loaded the registers
  output_registered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |=> reset_seen_q || $stable(
      q0_o
  ) && $stable(
      q1_o
  ));

  product_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |=> reset_seen_q || (q0_o ^ q1_o) == $past(
      product
  ));

  clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> reset_seen_q || q0_o == '0 && q1_o == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_hpc3_and dpk_hpc3_chk #(.Width(Width)) u_hpc3_chk (.*);
