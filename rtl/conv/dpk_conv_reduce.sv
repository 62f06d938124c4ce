module dpk_conv_reduce #(
    parameter  int unsigned Width  = 18,
    parameter  int unsigned IndexW = 16,
    parameter  int unsigned ErrorW = 24,
    localparam int unsigned RandW  = 5 * Width
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              clear_i,
    input  logic [IndexW-1:0] n_i,
    input  logic [ErrorW-1:0] error_i,
    input  logic [ Width-1:0] sum0_i,
    input  logic [ Width-1:0] sum1_i,
    input  logic              carry0_i,
    input  logic              carry1_i,
    input  logic [ RandW-1:0] rand_i,
    output logic [IndexW-1:0] index0_o,
    output logic [IndexW-1:0] index1_o
);

  localparam int unsigned AdderLatency = Width + 2;

  logic [Width-1:0] n_ext, n_twice, error_ext;
  logic [3:0] unused_error_carry, unused_sub_carry, unused_back_carry;

  assign n_ext = Width'(n_i);
  assign n_twice = n_ext << 1;
  assign error_ext = Width'(error_i);

  // carry error select, then u = sum - e * carry
  logic [Width-1:0] error_sel0, error_sel1;
  logic [Width-1:0] diff0, diff1;
  logic unused_diff;

  assign error_sel0 = carry0_i ? error_ext : '0;
  assign error_sel1 = carry1_i ? error_ext : '0;

  dpk_conv_adder #(
      .Width(Width)
  ) u_error (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (sum0_i),
      .x1_i   (sum1_i),
      .y0_i   (~error_sel0),
      .y1_i   (error_sel1),
      .cin0_i (1'b1),
      .cin1_i (1'b0),
      .rand_i (rand_i[2*Width-1:0]),
      .sum0_o (diff0),
      .sum1_o (diff1),
      .tap0_o (unused_error_carry[0]),
      .tap1_o (unused_error_carry[1]),
      .cout0_o(unused_error_carry[2]),
      .cout1_o(unused_error_carry[3])
  );

  // v = u - n
  logic [Width-1:0] less0, less1;

  dpk_conv_adder #(
      .Width  (Width),
      .PublicY(1'b1)
  ) u_sub (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (diff0),
      .x1_i   (diff1),
      .y0_i   (~n_ext),
      .y1_i   ('0),
      .cin0_i (1'b1),
      .cin1_i (1'b0),
      .rand_i (rand_i[3*Width-1:2*Width]),
      .sum0_o (less0),
      .sum1_o (less1),
      .tap0_o (unused_sub_carry[0]),
      .tap1_o (unused_sub_carry[1]),
      .cout0_o(unused_sub_carry[2]),
      .cout1_o(unused_sub_carry[3])
  );

  logic diff_sign0, diff_sign1;

  dpk_conv_delay #(
      .Width(1),
      .Depth(AdderLatency)
  ) u_sign0 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(diff0[Width-1]),
      .data_o(diff_sign0)
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(AdderLatency)
  ) u_sign1 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(diff1[Width-1]),
      .data_o(diff_sign1)
  );

  assign unused_diff = ^{diff0[Width-2:0], diff1[Width-2:0]};

  // add back 0, n or 2n, selected share by share by the signs of v and u. The selects
  // never overlap because u < 0 implies v < 0.
  logic [Width-1:0] back0, back1;
  logic [Width-1:0] final0, final1;

  assign back0 = (less0[Width-1] ? n_ext : '0) ^ (diff_sign0 ? (n_ext ^ n_twice) : '0);
  assign back1 = (less1[Width-1] ? n_ext : '0) ^ (diff_sign1 ? (n_ext ^ n_twice) : '0);

  dpk_conv_adder #(
      .Width(Width)
  ) u_back (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (less0),
      .x1_i   (less1),
      .y0_i   (back0),
      .y1_i   (back1),
      .cin0_i (1'b0),
      .cin1_i (1'b0),
      .rand_i (rand_i[5*Width-1:3*Width]),
      .sum0_o (final0),
      .sum1_o (final1),
      .tap0_o (unused_back_carry[0]),
      .tap1_o (unused_back_carry[1]),
      .cout0_o(unused_back_carry[2]),
      .cout1_o(unused_back_carry[3])
  );

  logic unused_final;

  assign unused_final = ^{final0[Width-1:IndexW], final1[Width-1:IndexW], error_i[ErrorW-1:Width]};
  assign index0_o = final0[IndexW-1:0];
  assign index1_o = final1[IndexW-1:0];

endmodule
