module dpk_conv_b2a #(
    parameter  int unsigned Width    = 32,
    parameter  int unsigned CarryTap = 24,
    localparam int unsigned RandW    = 3 * Width
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             clear_i,
    input  logic             in_valid_i,
    input  logic [Width-1:0] in_share0_i,
    input  logic [Width-1:0] in_share1_i,
    input  logic [RandW-1:0] rand_i,
    output logic             out_valid_o,
    output logic [Width-1:0] out_arith0_o,
    output logic [Width-1:0] out_arith1_o,
    output logic             out_tap0_o,
    output logic             out_tap1_o,
    output logic             out_carry0_o,
    output logic             out_carry1_o
);

  localparam int unsigned AdderLatency = Width + 2;

  logic [Width-1:0] mask, sum0, sum1;
  logic tap0, tap1, cout0, cout1;

  // share 1 is a fresh mask and share 0 is x minus the mask, opened below
  assign mask = rand_i[Width-1:0];

  dpk_conv_adder #(
      .Width   (Width),
      .CarryTap(CarryTap)
  ) u_sub (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (in_share0_i),
      .x1_i   (in_share1_i),
      .y0_i   ('0),
      .y1_i   (~mask),
      .cin0_i (1'b1),
      .cin1_i (1'b0),
      .rand_i (rand_i[RandW-1:Width]),
      .sum0_o (sum0),
      .sum1_o (sum1),
      .tap0_o (tap0),
      .tap1_o (tap1),
      .cout0_o(cout0),
      .cout1_o(cout1)
  );

  logic [Width-1:0] mask_line;
  logic valid_line;

  dpk_conv_delay #(
      .Width(Width + 1),
      .Depth(AdderLatency)
  ) u_mask (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i({in_valid_i, mask}),
      .data_o({valid_line, mask_line})
  );

  // open share 0 and turn the borrows into carries of the arithmetic shares
  logic [Width-1:0] arith0_q, arith1_q;
  logic valid_q;
  logic tap0_q, tap1_q, carry0_q, carry1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arith0_q <= '0;
      arith1_q <= '0;
      valid_q  <= 1'b0;
      tap0_q   <= 1'b0;
      tap1_q   <= 1'b0;
      carry0_q <= 1'b0;
      carry1_q <= 1'b0;
    end else if (en_i || clear_i) begin
      arith0_q <= (clear_i || !valid_line) ? '0 : sum0 ^ sum1;
      arith1_q <= clear_i ? '0 : mask_line;
      valid_q  <= !clear_i && valid_line;
      tap0_q   <= !clear_i && !tap0;
      tap1_q   <= !clear_i && tap1;
      carry0_q <= !clear_i && !cout0;
      carry1_q <= !clear_i && cout1;
    end
  end

  assign out_valid_o  = valid_q;
  assign out_arith0_o = arith0_q;
  assign out_arith1_o = arith1_q;
  assign out_tap0_o   = tap0_q;
  assign out_tap1_o   = tap1_q;
  assign out_carry0_o = carry0_q;
  assign out_carry1_o = carry1_q;

endmodule
