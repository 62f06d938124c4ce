module dpk_samp_barrett
  import dpk_pkg::*;
  import dpk_conv_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               en_i,
    input  logic               clear_i,
    input  logic [     NW-1:0] n_i,
    input  logic [       23:0] n_mu_i,
    input  logic [SampleW-1:0] value_i,
    input  logic               carry_i,
    output logic [ReduceW-1:0] rem_o,
    output logic               carry_o
);

  logic flop_en;

  assign flop_en = en_i || clear_i;

  // Local copies of the job parameters cut their wide fan-out from the sequencer out of the
  // multiplier stages. They follow every advance, and the first valid sample arrives many advances
  // after a job has loaded its parameters.
  logic [NW-1:0] n_q;
  logic [  23:0] n_mu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_q    <= '0;
      n_mu_q <= '0;
    end else if (flop_en) begin
      n_q    <= clear_i ? '0 : n_i;
      n_mu_q <= clear_i ? '0 : n_mu_i;
    end
  end

  // quotient estimate, (value * n_mu) >> 24 over two stages
  // Four 12 x 12 products keep the first stage short. Their sum is exactly value * n_mu.
  localparam int unsigned HalfW = 12;
  localparam int unsigned PartW = 2 * HalfW;

  logic [HalfW-1:0] value_low, value_high;
  logic [PartW-1:0] mu_ll_q, mu_lh_q, mu_hl_q, mu_hh_q;
  logic [SampleW-1:0] value_s1_q;
  logic carry_s1_q;

  assign value_low  = value_i[HalfW-1:0];
  assign value_high = value_i[SampleW-1:HalfW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mu_ll_q    <= '0;
      mu_lh_q    <= '0;
      mu_hl_q    <= '0;
      mu_hh_q    <= '0;
      value_s1_q <= '0;
      carry_s1_q <= 1'b0;
    end else if (flop_en) begin
      mu_ll_q    <= clear_i ? '0 : PartW'(value_low) * PartW'(n_mu_q[HalfW-1:0]);
      mu_lh_q    <= clear_i ? '0 : PartW'(value_low) * PartW'(n_mu_q[PartW-1:HalfW]);
      mu_hl_q    <= clear_i ? '0 : PartW'(value_high) * PartW'(n_mu_q[HalfW-1:0]);
      mu_hh_q    <= clear_i ? '0 : PartW'(value_high) * PartW'(n_mu_q[PartW-1:HalfW]);
      value_s1_q <= clear_i ? '0 : value_i;
      carry_s1_q <= !clear_i && carry_i;
    end
  end

  logic [47:0] mu_product;
  logic [ReduceW-1:0] quotient_q;
  logic [SampleW-1:0] value_s2_q;
  logic carry_s2_q;
  logic unused_product;

  assign mu_product = 48'(mu_ll_q) + (48'(mu_lh_q) << HalfW) + (48'(mu_hl_q) << HalfW) +
      (48'(mu_hh_q) << PartW);
  assign unused_product = ^{mu_product[23:0], mu_product[47:24+ReduceW]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quotient_q <= '0;
      value_s2_q <= '0;
      carry_s2_q <= 1'b0;
    end else if (flop_en) begin
      quotient_q <= clear_i ? '0 : mu_product[24+:ReduceW];
      value_s2_q <= clear_i ? '0 : value_s1_q;
      carry_s2_q <= !clear_i && carry_s1_q;
    end
  end

  // quotient times n over two stages
  logic [25:0] qn_low_q, qn_high_q;
  logic [SampleW-1:0] value_s3_q;
  logic carry_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qn_low_q   <= '0;
      qn_high_q  <= '0;
      value_s3_q <= '0;
      carry_s3_q <= 1'b0;
    end else if (flop_en) begin
      qn_low_q   <= clear_i ? '0 : 26'(quotient_q) * 26'(n_q[7:0]);
      qn_high_q  <= clear_i ? '0 : 26'(quotient_q) * 26'(n_q[15:8]);
      value_s3_q <= clear_i ? '0 : value_s2_q;
      carry_s3_q <= !clear_i && carry_s2_q;
    end
  end

  // remainder below 2n, then one conditional subtraction
  logic [SampleW-1:0] qn, rem_wide;
  logic [ReduceW-1:0] rem_s4_q, rem_s5_q;
  logic carry_s4_q, carry_s5_q;
  logic unused_rem;

  assign qn = SampleW'(qn_low_q) + SampleW'(qn_high_q << 8);
  assign rem_wide = value_s3_q - qn;
  assign unused_rem = ^{rem_wide[SampleW-1:ReduceW], qn_low_q[25:SampleW], qn_high_q[25:SampleW-8]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_s4_q   <= '0;
      carry_s4_q <= 1'b0;
      rem_s5_q   <= '0;
      carry_s5_q <= 1'b0;
    end else if (flop_en) begin
      rem_s4_q <= clear_i ? '0 : rem_wide[ReduceW-1:0];
      carry_s4_q <= !clear_i && carry_s3_q;
      rem_s5_q <= clear_i ? '0 : (rem_s4_q >= ReduceW'(n_q)) ? rem_s4_q - ReduceW'(n_q) : rem_s4_q;
      carry_s5_q <= !clear_i && carry_s4_q;
    end
  end

  assign rem_o   = rem_s5_q;
  assign carry_o = carry_s5_q;

endmodule
