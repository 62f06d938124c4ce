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
  logic cin0_q, cin1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cin0_q <= 1'b0;
      cin1_q <= 1'b0;
    end else if (en_i || clear_i) begin
      cin0_q <= !clear_i && cin0_i;
      cin1_q <= !clear_i && cin1_i;
    end
  end

  assign carry0[0] = cin0_q;
  assign carry1[0] = cin1_q;

  for (genvar i = 0; i < Width; i++) begin : g_bit
    logic xb0, xb1, yb0, yb1, pb0, pb1;
    logic xa0_q, xa1_q, pa0_q, pa1_q;
    logic prop0, prop1, gen0, gen1;

    // operands skewed to their bit slot: b side at cycle i, a side at cycle i + 1
    dpk_conv_delay #(
        .Width(2),
        .Depth(i)
    ) u_skew0 (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .data_i({x0_i[i], y0_i[i]}),
        .data_o({xb0, yb0})
    );

    dpk_conv_delay #(
        .Width(2),
        .Depth(i)
    ) u_skew1 (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .data_i({x1_i[i], PublicY ? 1'b0 : y1_i[i]}),
        .data_o({xb1, yb1})
    );

    assign pb0 = xb0 ^ yb0;
    assign pb1 = xb1 ^ yb1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        xa0_q <= 1'b0;
        xa1_q <= 1'b0;
        pa0_q <= 1'b0;
        pa1_q <= 1'b0;
      end else if (en_i || clear_i) begin
        xa0_q <= !clear_i && xb0;
        xa1_q <= !clear_i && xb1;
        pa0_q <= !clear_i && pb0;
        pa1_q <= !clear_i && pb1;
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
        .b0_i  (pb0),
        .b1_i  (pb1),
        .rand_i(rand_i[i]),
        .q0_o  (prop0),
        .q1_o  (prop1)
    );

    // generate
    if (PublicY) begin : g_public
      logic gen0_q, gen1_q, gen0_qq, gen1_qq;
      logic unused_xa;

      assign unused_xa = xa0_q ^ xa1_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          gen0_q  <= 1'b0;
          gen1_q  <= 1'b0;
          gen0_qq <= 1'b0;
          gen1_qq <= 1'b0;
        end else if (en_i || clear_i) begin
          gen0_q  <= !clear_i && xb0 && yb0;
          gen1_q  <= !clear_i && xb1 && yb0;
          gen0_qq <= !clear_i && gen0_q;
          gen1_qq <= !clear_i && gen1_q;
        end
      end

      assign gen0 = gen0_qq;
      assign gen1 = gen1_qq;
    end else begin : g_masked
      dpk_hpc2_and #(
          .Width(1)
      ) u_gen (
          .clk_i,
          .rst_ni,
          .en_i,
          .clear_i,
          .a0_i  (xa0_q),
          .a1_i  (xa1_q),
          .b0_i  (yb0),
          .b1_i  (yb1),
          .rand_i(rand_i[Width+i]),
          .q0_o  (gen0),
          .q1_o  (gen1)
      );
    end

    assign carry0[i+1] = gen0 ^ prop0;
    assign carry1[i+1] = gen1 ^ prop1;
    assign bit_sum0[i] = pa0_q ^ carry0[i];
    assign bit_sum1[i] = pa1_q ^ carry1[i];

    // sums line up with the carry out at cycle Width + 2
    if (KeepSum) begin : g_sum
      dpk_conv_delay #(
          .Width(1),
          .Depth(Width - i + 1)
      ) u_deskew0 (
          .clk_i,
          .rst_ni,
          .en_i,
          .clear_i,
          .data_i(bit_sum0[i]),
          .data_o(sum0_o[i])
      );

      dpk_conv_delay #(
          .Width(1),
          .Depth(Width - i + 1)
      ) u_deskew1 (
          .clk_i,
          .rst_ni,
          .en_i,
          .clear_i,
          .data_i(bit_sum1[i]),
          .data_o(sum1_o[i])
      );
    end else begin : g_no_sum
      logic unused_sum;

      assign unused_sum = bit_sum0[i] ^ bit_sum1[i];
      assign sum0_o[i]  = 1'b0;
      assign sum1_o[i]  = 1'b0;
    end
  end

  // carry taps, aligned with the sums
  dpk_conv_delay #(
      .Width(1),
      .Depth(Width - CarryTap + 1)
  ) u_tap0 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(carry0[CarryTap]),
      .data_o(tap0_o)
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(Width - CarryTap + 1)
  ) u_tap1 (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(carry1[CarryTap]),
      .data_o(tap1_o)
  );

  logic cout0_q, cout1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cout0_q <= 1'b0;
      cout1_q <= 1'b0;
    end else if (en_i || clear_i) begin
      cout0_q <= !clear_i && carry0[Width];
      cout1_q <= !clear_i && carry1[Width];
    end
  end

  assign cout0_o = cout0_q;
  assign cout1_o = cout1_q;

endmodule
