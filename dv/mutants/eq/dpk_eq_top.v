module dpk_eq_top (
    input clk_i,
    input rst_ni
);

  // reset is held in the first cycle, and both copies share every later reset
  reg started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  // the inputs left open here are free in every cycle and shared by both copies
  wire trigger;

  dpk_eq_miter u_miter (
      .in_clk_i(clk_i),
      .in_rst_ni(rst_ni && started),
      .trigger(trigger)
  );

  always @* assert (!trigger);

endmodule
