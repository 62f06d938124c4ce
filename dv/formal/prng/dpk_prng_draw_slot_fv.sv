// Proof model of a gated draw slot. The solver steps every flop on one global clock and would
// ignore the gate, so the gate is taken as the enable it is in cycle terms: the slot loads at the
// edge that ends a cycle with its gate flop high.
module dpk_prng_draw_slot
  import dpk_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             open_i,
    input  logic             wipe_i,
    input  logic [WordW-1:0] data_i,
    output logic [WordW-1:0] data_o
);

  logic open_q, wipe_q;
  logic [WordW-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      wipe_q <= 1'b0;
      data_q <= '0;
    end else begin
      open_q <= open_i || wipe_i;
      wipe_q <= wipe_i;
      if (open_q) data_q <= wipe_q ? '0 : data_i;
    end
  end

  assign data_o = data_q;

endmodule
