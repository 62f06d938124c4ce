// The proofs run on one global clock, which cannot pass through the gate cell's latch, so here the
// wrapper is a wire and the harness holds every lane enable high.
module dpk_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    output logic clk_o
);

  assign clk_o = clk_i;

  always_comb begin
    assert (en_i);
  end

endmodule
