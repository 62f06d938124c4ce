module dpk_mul_gated_reg #(
    parameter int unsigned Width = 16
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             open_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  // gate enable from a flop, so the gated clock never glitches
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= 1'b0;
    else open_q <= open_i;
  end

  logic gated_clk;

  dpk_clk_gate u_gate (
      .clk_i,
      .en_i (open_q),
      .clk_o(gated_clk)
  );

  // no enable and no hold multiplexer: the input cone is the data bus alone
  logic [Width-1:0] data_q;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) data_q <= '0;
    else data_q <= data_i;
  end

  assign data_o = data_q;

endmodule
