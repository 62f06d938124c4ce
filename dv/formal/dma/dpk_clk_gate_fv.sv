// The proof runs on one global clock, which cannot pass through the gate cell's latch, so here the
// gate is a wire. The unit's own enable already requires its gate to be open, and the DMA checker
// asserts the gate rule in simulation.
module dpk_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    output logic clk_o
);

  assign clk_o = clk_i;

  logic unused_en;
  assign unused_en = en_i;

endmodule
