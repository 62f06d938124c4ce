module dpk_hpc3_chk #(
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic             clear_i,
    input logic [Width-1:0] x0_i,
    input logic [Width-1:0] x1_i,
    input logic [Width-1:0] y0_i,
    input logic [Width-1:0] y1_i,
    input logic [Width-1:0] inner0_q,
    input logic [Width-1:0] cross0_q,
    input logic [Width-1:0] blind0_q,
    input logic [Width-1:0] inner1_q,
    input logic [Width-1:0] cross1_q,
    input logic [Width-1:0] blind1_q,
    input logic [Width-1:0] z0_o,
    input logic [Width-1:0] z1_o
);

  logic hold, load;
  logic [  Width-1:0] product;
  logic [6*Width-1:0] registers;

  assign hold = !en_i && !clear_i;
  assign load = en_i && !clear_i;
  assign product = (x0_i ^ x1_i) & (y0_i ^ y1_i);
  assign registers = {inner0_q, cross0_q, blind0_q, inner1_q, cross1_q, blind1_q};

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  register_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |=> $stable(registers));

  // the outputs move only after a clock edge that loaded the registers
  output_registered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |=> $stable(z0_o) && $stable(z1_o));

  product_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |=> (z0_o ^ z1_o) == $past(product));

  clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> z0_o == '0 && z1_o == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_hpc3_and dpk_hpc3_chk #(.Width(Width)) u_hpc3_chk (.*);
