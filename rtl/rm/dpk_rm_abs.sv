module dpk_rm_abs
  import dpk_rm_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                en_i,
    input  logic                clear_i,
    input  logic                in_valid_i,
    input  logic [  ArithW-1:0] in_value0_i,
    input  logic [  ArithW-1:0] in_value1_i,
    input  logic [AbsRandW-1:0] rand_i,
    output logic                out_valid_o,
    output logic [    RecW-1:0] out_rec0_o,
    output logic [    RecW-1:0] out_rec1_o
);

  // |v| = (v xor s) + s on the low bits, with the sign s as a shared carry in
  logic sign0, sign1;
  logic [MagW-1:0] ones0, ones1, mag0, mag1;

  assign sign0 = in_value0_i[ArithW-1];
  assign sign1 = in_value1_i[ArithW-1];
  assign ones0 = in_value0_i[MagW-1:0] ^ {MagW{sign0}};
  assign ones1 = in_value1_i[MagW-1:0] ^ {MagW{sign1}};

  logic unused_tap0, unused_tap1, unused_cout0, unused_cout1;

  dpk_conv_adder #(
      .Width  (MagW),
      .PublicY(1'b1)
  ) u_inc (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (ones0),
      .x1_i   (ones1),
      .y0_i   ('0),
      .y1_i   ('0),
      .cin0_i (sign0),
      .cin1_i (sign1),
      .rand_i,
      .sum0_o (mag0),
      .sum1_o (mag1),
      .tap0_o (unused_tap0),
      .tap1_o (unused_tap1),
      .cout0_o(unused_cout0),
      .cout1_o(unused_cout1)
  );

  logic sign0_line, sign1_line, valid_line;

  dpk_conv_delay #(
      .Width(1),
      .Depth(AbsLatency)
  ) u_sign0 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(sign0),
      .data_o(sign0_line)
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(AbsLatency)
  ) u_sign1 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(sign1),
      .data_o(sign1_line)
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(AbsLatency)
  ) u_valid (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(in_valid_i),
      .data_o(valid_line)
  );

  logic unused_bits;

  assign unused_bits = ^{unused_tap0, unused_tap1, unused_cout0, unused_cout1};

  assign out_valid_o = valid_line;
  assign out_rec0_o  = RecW'({sign0_line, mag0});
  assign out_rec1_o  = RecW'({sign1_line, mag1});

endmodule
