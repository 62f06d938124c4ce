module dpk_samp_scale
  import dpk_pkg::*;
  import dpk_conv_pkg::*;
  import dpk_samp_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  en_i,
    input  logic                  clear_i,
    input  logic                  in_valid_i,
    input  logic [      B2AW-1:0] in_arith0_i,
    input  logic [      B2AW-1:0] in_arith1_i,
    input  logic                  in_carry0_i,
    input  logic                  in_carry1_i,
    input  logic [        NW-1:0] index_i,
    input  logic [        NW-1:0] span_i,
    input  logic [ScaleRandW-1:0] rand_i,
    output logic                  out_valid_o,
    output logic [  SupportW-1:0] support0_o,
    output logic [  SupportW-1:0] support1_o
);

  localparam int unsigned HalfW = B2AW / 2;
  localparam int unsigned PartW = HalfW + NW;
  localparam int unsigned AddLatency = (B2AW + 2) + (ProductW - B2AW + 2);
  localparam int unsigned SubLatency = SupportW + 2;

  logic flop_en;

  assign flop_en = en_i || clear_i;

  // partial products
  logic [PartW-1:0] low0_s1_q, high0_s1_q, low1_s1_q, high1_s1_q;
  logic [NW-1:0] index_s1_q, span_s1_q;
  logic valid_s1_q, carry0_s1_q, carry1_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low0_s1_q   <= '0;
      high0_s1_q  <= '0;
      low1_s1_q   <= '0;
      high1_s1_q  <= '0;
      index_s1_q  <= '0;
      span_s1_q   <= '0;
      valid_s1_q  <= 1'b0;
      carry0_s1_q <= 1'b0;
      carry1_s1_q <= 1'b0;
    end else if (flop_en) begin
      low0_s1_q   <= clear_i ? '0 : PartW'(in_arith0_i[HalfW-1:0]) * PartW'(span_i);
      high0_s1_q  <= clear_i ? '0 : PartW'(in_arith0_i[B2AW-1:HalfW]) * PartW'(span_i);
      low1_s1_q   <= clear_i ? '0 : PartW'(in_arith1_i[HalfW-1:0]) * PartW'(span_i);
      high1_s1_q  <= clear_i ? '0 : PartW'(in_arith1_i[B2AW-1:HalfW]) * PartW'(span_i);
      index_s1_q  <= clear_i ? '0 : index_i;
      span_s1_q   <= clear_i ? '0 : span_i;
      valid_s1_q  <= !clear_i && in_valid_i;
      carry0_s1_q <= !clear_i && in_carry0_i;
      carry1_s1_q <= !clear_i && in_carry1_i;
    end
  end

  // full products
  logic [ProductW-1:0] product0_s2_q, product1_s2_q;
  logic [NW-1:0] index_s2_q, span_s2_q;
  logic valid_s2_q, carry0_s2_q, carry1_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product0_s2_q <= '0;
      product1_s2_q <= '0;
      index_s2_q <= '0;
      span_s2_q <= '0;
      valid_s2_q <= 1'b0;
      carry0_s2_q <= 1'b0;
      carry1_s2_q <= 1'b0;
    end else if (flop_en) begin
      product0_s2_q <= clear_i ? '0 : ProductW'(low0_s1_q) + (ProductW'(high0_s1_q) << HalfW);
      product1_s2_q <= clear_i ? '0 : ProductW'(low1_s1_q) + (ProductW'(high1_s1_q) << HalfW);
      index_s2_q <= clear_i ? '0 : index_s1_q;
      span_s2_q <= clear_i ? '0 : span_s1_q;
      valid_s2_q <= !clear_i && valid_s1_q;
      carry0_s2_q <= !clear_i && carry0_s1_q;
      carry1_s2_q <= !clear_i && carry1_s1_q;
    end
  end

  // i enters share 0 at bit 32, which is cheaper than a boolean add
  localparam int unsigned TopW = ProductW - B2AW;

  logic [ProductW-1:0] product0_s3_q, product1_s3_q;
  logic [NW-1:0] span_s3_q;
  logic valid_s3_q, carry0_s3_q, carry1_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product0_s3_q <= '0;
      product1_s3_q <= '0;
      span_s3_q <= '0;
      valid_s3_q <= 1'b0;
      carry0_s3_q <= 1'b0;
      carry1_s3_q <= 1'b0;
    end else if (flop_en) begin
      product0_s3_q <= clear_i ? '0 : {
        product0_s2_q[ProductW-1:B2AW] + TopW'(index_s2_q), product0_s2_q[B2AW-1:0]
      };
      product1_s3_q <= clear_i ? '0 : product1_s2_q;
      span_s3_q <= clear_i ? '0 : span_s2_q;
      valid_s3_q <= !clear_i && valid_s2_q;
      carry0_s3_q <= !clear_i && carry0_s2_q;
      carry1_s3_q <= !clear_i && carry1_s2_q;
    end
  end

  // arithmetic to boolean: the low 32 bits give only their carry, which enters the top 16 bits
  localparam int unsigned LowLatency = B2AW + 2;

  logic low_cout0, low_cout1;
  logic [B2AW-1:0] unused_low0, unused_low1;
  logic [1:0] unused_low_tap;

  dpk_conv_adder #(
      .Width  (B2AW),
      .KeepSum(1'b0)
  ) u_low (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (product0_s3_q[B2AW-1:0]),
      .x1_i   ('0),
      .y0_i   ('0),
      .y1_i   (product1_s3_q[B2AW-1:0]),
      .cin0_i (1'b0),
      .cin1_i (1'b0),
      .rand_i (rand_i[2*B2AW-1:0]),
      .sum0_o (unused_low0),
      .sum1_o (unused_low1),
      .tap0_o (unused_low_tap[0]),
      .tap1_o (unused_low_tap[1]),
      .cout0_o(low_cout0),
      .cout1_o(low_cout1)
  );

  logic [TopW-1:0] top0_line, top1_line;

  dpk_conv_delay #(
      .Width(TopW),
      .Depth(LowLatency)
  ) u_top0 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(product0_s3_q[ProductW-1:B2AW]),
      .data_o(top0_line)
  );

  dpk_conv_delay #(
      .Width(TopW),
      .Depth(LowLatency)
  ) u_top1 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(product1_s3_q[ProductW-1:B2AW]),
      .data_o(top1_line)
  );

  logic [TopW-1:0] sum0, sum1;
  logic [3:0] unused_top_carry;

  dpk_conv_adder #(
      .Width(TopW)
  ) u_top (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (top0_line),
      .x1_i   ('0),
      .y0_i   ('0),
      .y1_i   (top1_line),
      .cin0_i (low_cout0),
      .cin1_i (low_cout1),
      .rand_i (rand_i[2*B2AW+:2*TopW]),
      .sum0_o (sum0),
      .sum1_o (sum1),
      .tap0_o (unused_top_carry[0]),
      .tap1_o (unused_top_carry[1]),
      .cout0_o(unused_top_carry[2]),
      .cout1_o(unused_top_carry[3])
  );

  logic carry0_line, carry1_line, valid_line;
  logic [NW-1:0] span_line;

  dpk_conv_delay #(
      .Width(1),
      .Depth(AddLatency)
  ) u_carry0 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(carry0_s3_q),
      .data_o(carry0_line)
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(AddLatency)
  ) u_carry1 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(carry1_s3_q),
      .data_o(carry1_line)
  );

  dpk_conv_delay #(
      .Width(NW + 1),
      .Depth(AddLatency)
  ) u_span (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i({valid_s3_q, span_s3_q}),
      .data_o({valid_line, span_line})
  );

  // a carry of the arithmetic shares added n - i at bit 32, so it is taken off again
  logic [SupportW-1:0] error0, error1, support0, support1;
  logic [3:0] unused_sub_carry;
  logic unused_low;

  assign error0 = carry0_line ? SupportW'(span_line) : '0;
  assign error1 = carry1_line ? SupportW'(span_line) : '0;
  assign unused_low = ^{unused_low0, unused_low1, unused_low_tap};

  dpk_conv_adder #(
      .Width(SupportW)
  ) u_sub (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (sum0),
      .x1_i   (sum1),
      .y0_i   (~error0),
      .y1_i   (error1),
      .cin0_i (1'b1),
      .cin1_i (1'b0),
      .rand_i (rand_i[2*ProductW+:2*SupportW]),
      .sum0_o (support0),
      .sum1_o (support1),
      .tap0_o (unused_sub_carry[0]),
      .tap1_o (unused_sub_carry[1]),
      .cout0_o(unused_sub_carry[2]),
      .cout1_o(unused_sub_carry[3])
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(SubLatency)
  ) u_valid (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(valid_line),
      .data_o(out_valid_o)
  );

  assign support0_o = support0;
  assign support1_o = support1;

endmodule
