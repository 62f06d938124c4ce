module dpk_cov_submodn #(
    parameter int unsigned Width = 16
) (
    input logic             clk_i,
    input logic             en_i,
    input logic [Width-1:0] n_i,
    input logic             rsp_valid_o,
    input logic [Width-1:0] rsp_sa0_o
);

  // rotation shares at both ends of the range
  cov_share_zero : cover property (@(posedge clk_i) en_i && rsp_valid_o && rsp_sa0_o == '0);
  cov_share_top : cover property (@(posedge clk_i) en_i && rsp_valid_o && rsp_sa0_o == n_i - 1'b1);

endmodule

bind dpk_conv_submodn dpk_cov_submodn #(.Width(Width)) u_cov_submodn (.*);
