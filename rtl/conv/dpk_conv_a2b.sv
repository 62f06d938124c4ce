module dpk_conv_a2b #(
    parameter  int unsigned Width   = 48,
    localparam int unsigned RandW   = 2 * Width,
    localparam int unsigned Latency = Width + 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             clear_i,
    input  logic             in_valid_i,
    input  logic [Width-1:0] in_arith0_i,
    input  logic [Width-1:0] in_arith1_i,
    input  logic [RandW-1:0] rand_i,
    output logic             out_valid_o,
    output logic [Width-1:0] out_share0_o,
    output logic [Width-1:0] out_share1_o
);

  logic cout0, cout1, tap0, tap1;

  // each arithmetic share enters as a boolean sharing with a zero partner
  dpk_conv_adder #(
      .Width(Width)
  ) u_add (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (in_arith0_i),
      .x1_i   ('0),
      .y0_i   ('0),
      .y1_i   (in_arith1_i),
      .cin0_i (1'b0),
      .cin1_i (1'b0),
      .rand_i (rand_i),
      .sum0_o (out_share0_o),
      .sum1_o (out_share1_o),
      .tap0_o (tap0),
      .tap1_o (tap1),
      .cout0_o(cout0),
      .cout1_o(cout1)
  );

  logic unused_carry;

  assign unused_carry = ^{cout0, cout1, tap0, tap1};

  dpk_conv_delay #(
      .Width(1),
      .Depth(Latency)
  ) u_valid (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(in_valid_i),
      .data_o(out_valid_o)
  );

endmodule
