module dpk_pulse_catch (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic sync_rst_ni,
    input  logic pulse_i,
    output logic level_o
);

  logic caught_q, seen;

  // The input sets the flop without a clock edge, so a pulse between two edges or while the clock
  // stands is held until the synchronizer has passed it on. The set keeps the flop high for as long
  // as the input stays high, whatever the clear below asks. An input still high when rst_ni
  // releases sets the cell at once and the simulation only at the next edge, which nothing sees,
  // because the synchronizer stays in reset for two more edges.
  always_ff @(posedge clk_i or negedge rst_ni or posedge pulse_i) begin
    if (!rst_ni) caught_q <= 1'b0;
    else if (pulse_i) caught_q <= 1'b1;
    else if (caught_q && seen) caught_q <= 1'b0;
  end

  dpk_sync2 u_sync (
      .clk_i (clk_i),
      .rst_ni(sync_rst_ni),
      .d_i   (caught_q),
      .q_o   (seen)
  );

  assign level_o = seen;

endmodule
