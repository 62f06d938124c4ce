module dpk_hpc1_and #(
    parameter int unsigned Width = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             clear_i,
    input  logic [Width-1:0] a0_i,
    input  logic [Width-1:0] a1_i,
    input  logic [Width-1:0] b0_i,
    input  logic [Width-1:0] b1_i,
    input  logic [Width-1:0] ref_rand_i,
    input  logic [Width-1:0] mul_rand_i,
    output logic [Width-1:0] a0_o,
    output logic [Width-1:0] a1_o,
    output logic [Width-1:0] b0_o,
    output logic [Width-1:0] b1_o,
    output logic [Width-1:0] q0_o,
    output logic [Width-1:0] q1_o
);

  logic [Width-1:0] a0_q, a1_q, b0_q, b1_q;
  logic [Width-1:0] p00_q, p01_q, p10_q, p11_q;
  logic flop_en;

  assign flop_en = en_i || clear_i;

  // refresh b, align a
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a0_q <= '0;
      a1_q <= '0;
      b0_q <= '0;
      b1_q <= '0;
    end else if (flop_en) begin
      a0_q <= clear_i ? '0 : a0_i;
      a1_q <= clear_i ? '0 : a1_i;
      b0_q <= clear_i ? '0 : b0_i ^ ref_rand_i;
      b1_q <= clear_i ? '0 : b1_i ^ ref_rand_i;
    end
  end

  // domain-oriented products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p00_q <= '0;
      p01_q <= '0;
      p10_q <= '0;
      p11_q <= '0;
    end else if (flop_en) begin
      p00_q <= clear_i ? '0 : a0_q & b0_q;
      p01_q <= clear_i ? '0 : (a0_q & b1_q) ^ mul_rand_i;
      p10_q <= clear_i ? '0 : (a1_q & b0_q) ^ mul_rand_i;
      p11_q <= clear_i ? '0 : a1_q & b1_q;
    end
  end

  assign a0_o = a0_q;
  assign a1_o = a1_q;
  assign b0_o = b0_q;
  assign b1_o = b1_q;
  assign q0_o = p00_q ^ p01_q;
  assign q1_o = p11_q ^ p10_q;

endmodule
