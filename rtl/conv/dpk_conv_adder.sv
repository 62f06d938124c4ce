module dpk_conv_adder #(
    parameter  int unsigned Width    = 32,
    parameter  int unsigned CarryTap = Width,
    parameter  bit          PublicY  = 1'b0,
    parameter  bit          KeepSum  = 1'b1,
    localparam int unsigned RandW    = PublicY ? Width : 2 * Width
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             clear_i,
    input  logic [Width-1:0] x0_i,
    input  logic [Width-1:0] x1_i,
    input  logic [Width-1:0] y0_i,
    input  logic [Width-1:0] y1_i,
    input  logic             cin0_i,
    input  logic             cin1_i,
    input  logic [RandW-1:0] rand_i,
    output logic [Width-1:0] sum0_o,
    output logic [Width-1:0] sum1_o,
    output logic             tap0_o,
    output logic             tap1_o,
    output logic             cout0_o,
    output logic             cout1_o
);

  logic [Width:0] carry0, carry1;
  logic [Width-1:0] bit_sum0, bit_sum1;

  // carry in enters with bit 0, one cycle after the inputs
  logic [1:0] cin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cin_q <= '0;
    else if (en_i || clear_i) cin_q <= clear_i ? '0 : {cin1_i, cin0_i};
  end

  assign carry0[0] = cin_q[0];
  assign carry1[0] = cin_q[1];

  for (genvar i = 0; i < Width; i++) begin : g_bit
    logic [1:0] xb, yb, pb, xa, pa;
    logic [1:0] prop_and, gen_and;

    // operands skewed to their bit slot: b side at cycle i, a side at cycle i + 1
    dpk_conv_delay #(
        .Width(4),
        .Depth(i)
    ) u_skew_b (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .data_i({x1_i[i], x0_i[i], PublicY ? 1'b0 : y1_i[i], y0_i[i]}),
        .data_o({xb, yb})
    );

    assign pb = xb ^ yb;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        xa <= '0;
        pa <= '0;
      end else if (en_i || clear_i) begin
        xa <= clear_i ? '0 : xb;
        pa <= clear_i ? '0 : pb;
      end
    end

    // carry and propagate
    dpk_hpc2_and #(
        .Width(1)
    ) u_prop (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .a0_i  (carry0[i]),
        .a1_i  (carry1[i]),
        .b0_i  (pb[0]),
        .b1_i  (pb[1]),
        .rand_i(rand_i[i]),
        .q0_o  (prop_and[0]),
        .q1_o  (prop_and[1])
    );

    // generate
    if (PublicY) begin : g_public
      logic [1:0] gen_q, gen_qq;
      logic unused_xa;

      assign unused_xa = ^xa;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          gen_q  <= '0;
          gen_qq <= '0;
        end else if (en_i || clear_i) begin
          gen_q  <= clear_i ? '0 : xb & {2{yb[0]}};
          gen_qq <= clear_i ? '0 : gen_q;
        end
      end

      assign gen_and = gen_qq;
    end else begin : g_masked
      dpk_hpc2_and #(
          .Width(1)
      ) u_gen (
          .clk_i,
          .rst_ni,
          .en_i,
          .clear_i,
          .a0_i  (xa[0]),
          .a1_i  (xa[1]),
          .b0_i  (yb[0]),
          .b1_i  (yb[1]),
          .rand_i(rand_i[Width+i]),
          .q0_o  (gen_and[0]),
          .q1_o  (gen_and[1])
      );
    end

    assign carry0[i+1] = gen_and[0] ^ prop_and[0];
    assign carry1[i+1] = gen_and[1] ^ prop_and[1];
    assign bit_sum0[i] = pa[0] ^ carry0[i];
    assign bit_sum1[i] = pa[1] ^ carry1[i];

    // sums line up with the carry out at cycle Width + 2
    if (KeepSum) begin : g_sum
      dpk_conv_delay #(
          .Width(2),
          .Depth(Width - i + 1)
      ) u_deskew (
          .clk_i,
          .rst_ni,
          .en_i,
          .clear_i,
          .data_i({bit_sum1[i], bit_sum0[i]}),
          .data_o({sum1_o[i], sum0_o[i]})
      );
    end else begin : g_no_sum
      logic unused_sum;

      assign unused_sum = ^{bit_sum1[i], bit_sum0[i]};
      assign sum0_o[i]  = 1'b0;
      assign sum1_o[i]  = 1'b0;
    end
  end

  // carry taps, aligned with the sums
  logic [1:0] tap_line;

  dpk_conv_delay #(
      .Width(2),
      .Depth(Width - CarryTap + 1)
  ) u_tap (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i({carry1[CarryTap], carry0[CarryTap]}),
      .data_o(tap_line)
  );

  logic [1:0] cout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cout_q <= '0;
    else if (en_i || clear_i) cout_q <= clear_i ? '0 : {carry1[Width], carry0[Width]};
  end

  assign tap0_o  = tap_line[0];
  assign tap1_o  = tap_line[1];
  assign cout0_o = cout_q[0];
  assign cout1_o = cout_q[1];

endmodule
