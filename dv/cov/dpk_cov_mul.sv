module dpk_cov_mul
  import dpk_pkg::*;
(
    input logic             clk_i,
    input logic             start,
    input logic [LaneW-1:0] lanes_log2,
    input logic             hiding
);

  // lane count and hiding of each multiplication
  logic [3:0] sweep_kind;
  assign sweep_kind = start ? {1'b1, hiding, lanes_log2} : '0;

  covergroup cg_mul @(posedge clk_i);
    lanes: coverpoint sweep_kind {
      bins lanes1 = {{2'b10, 2'd0}};
      bins lanes2 = {{2'b10, 2'd1}};
      bins lanes4 = {{2'b10, 2'd2}};
      bins lanes1_hiding = {{2'b11, 2'd0}};
      bins lanes2_hiding = {{2'b11, 2'd1}};
      bins lanes4_hiding = {{2'b11, 2'd2}};
    }
  endgroup

  cg_mul u_cg_mul = new();

endmodule

bind dpk_mul dpk_cov_mul u_cov_mul (
    .clk_i     (clk_i),
    .start     (seq_mul_en_i && seq_mul_start_i),
    .lanes_log2(seq_all_param_i.lanes_log2),
    .hiding    (seq_all_param_i.hiding)
);
