// Proof model of the gated share register. The solver steps every flop on one global clock and
// would ignore the gate, so the gate is taken as the enable it is in cycle terms: the register
// loads at the edge that ends a cycle with its enable flop high.
module dpk_mul_gated_reg #(
    parameter int unsigned Width = 16
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             open_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic open_q;
  logic [Width-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      data_q <= '0;
    end else begin
      open_q <= open_i;
      if (open_q) data_q <= data_i;
    end
  end

  assign data_o = data_q;

endmodule
