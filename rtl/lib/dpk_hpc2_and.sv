module dpk_hpc2_and #(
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
    input  logic [Width-1:0] rand_i,
    output logic [Width-1:0] q0_o,
    output logic [Width-1:0] q1_o
);

  // b and rand are taken one cycle ahead of a, and q follows a by one cycle
  logic [Width-1:0] b0_q, b1_q, r_q, b0r_q, b1r_q;
  logic [Width-1:0] p00_q, p01_q, p0r_q, p11_q, p10_q, p1r_q;
  logic flop_en;

  assign flop_en = en_i || clear_i;

  // first stage on b
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b0_q  <= '0;
      b1_q  <= '0;
      r_q   <= '0;
      b0r_q <= '0;
      b1r_q <= '0;
    end else if (flop_en) begin
      b0_q  <= clear_i ? '0 : b0_i;
      b1_q  <= clear_i ? '0 : b1_i;
      r_q   <= clear_i ? '0 : rand_i;
      b0r_q <= clear_i ? '0 : b0_i ^ rand_i;
      b1r_q <= clear_i ? '0 : b1_i ^ rand_i;
    end
  end

  // products with a
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p00_q <= '0;
      p01_q <= '0;
      p0r_q <= '0;
      p11_q <= '0;
      p10_q <= '0;
      p1r_q <= '0;
    end else if (flop_en) begin
      p00_q <= clear_i ? '0 : a0_i & b0_q;
      p01_q <= clear_i ? '0 : a0_i & b1r_q;
      p0r_q <= clear_i ? '0 : ~a0_i & r_q;
      p11_q <= clear_i ? '0 : a1_i & b1_q;
      p10_q <= clear_i ? '0 : a1_i & b0r_q;
      p1r_q <= clear_i ? '0 : ~a1_i & r_q;
    end
  end

  assign q0_o = p00_q ^ p01_q ^ p0r_q;
  assign q1_o = p11_q ^ p10_q ^ p1r_q;

endmodule
