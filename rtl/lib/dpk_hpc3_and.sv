module dpk_hpc3_and #(
    parameter int unsigned Width = 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               en_i,
    input  logic               clear_i,
    input  logic [  Width-1:0] a0_i,
    input  logic [  Width-1:0] a1_i,
    input  logic [  Width-1:0] b0_i,
    input  logic [  Width-1:0] b1_i,
    input  logic [2*Width-1:0] rand_i,
    output logic [  Width-1:0] q0_o,
    output logic [  Width-1:0] q1_o
);

  logic [Width-1:0] rand_cross, rand_blind;
  logic [Width-1:0] inner0_d, cross0_d, blind0_d;
  logic [Width-1:0] inner1_d, cross1_d, blind1_d;
  logic [Width-1:0] inner0_q, cross0_q, blind0_q;
  logic [Width-1:0] inner1_q, cross1_q, blind1_q;

  // fresh bits, interleaved per gadget
  for (genvar i = 0; i < Width; i++) begin : gen_rand
    assign rand_cross[i] = rand_i[2*i];
    assign rand_blind[i] = rand_i[2*i+1];
  end

  // share 0 terms
  assign inner0_d = a0_i & b0_i;
  assign cross0_d = (a0_i & (b1_i ^ rand_cross)) ^ rand_blind;
  assign blind0_d = (~a0_i & rand_cross) ^ rand_blind;

  // share 1 terms
  assign inner1_d = a1_i & b1_i;
  assign cross1_d = (a1_i & (b0_i ^ rand_cross)) ^ rand_blind;
  assign blind1_d = (~a1_i & rand_cross) ^ rand_blind;

  // every product term is registered before the shares are compressed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner0_q <= '0;
      cross0_q <= '0;
      blind0_q <= '0;
    end else if (en_i || clear_i) begin
      inner0_q <= clear_i ? '0 : inner0_d;
      cross0_q <= clear_i ? '0 : cross0_d;
      blind0_q <= clear_i ? '0 : blind0_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner1_q <= '0;
      cross1_q <= '0;
      blind1_q <= '0;
    end else if (en_i || clear_i) begin
      inner1_q <= clear_i ? '0 : inner1_d;
      cross1_q <= clear_i ? '0 : cross1_d;
      blind1_q <= clear_i ? '0 : blind1_d;
    end
  end

  // compression, sharewise
  assign q0_o = inner0_q ^ cross0_q ^ blind0_q;
  assign q1_o = inner1_q ^ cross1_q ^ blind1_q;

endmodule
