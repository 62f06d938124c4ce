module dpk_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    output logic clk_o
);

  // the block has no scan chain, so the test enable is tied off
  ICGx2_ASAP7_75t_R u_cell (
      .GCLK(clk_o),
      .ENA (en_i),
      .SE  (1'b0),
      .CLK (clk_i)
  );

endmodule
