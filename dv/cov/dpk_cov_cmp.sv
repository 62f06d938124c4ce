module dpk_cov_cmp (
    input logic clk_i,
    input logic rst_ni,
    input logic key_valid_o,
    input logic key_ready_i,
    input logic key_share_o
);

  // the consumer holds off a beat of each share
  cov_key_stall_share0 :
  cover property (@(posedge clk_i) rst_ni && key_valid_o && !key_ready_i && !key_share_o);
  cov_key_stall_share1 :
  cover property (@(posedge clk_i) rst_ni && key_valid_o && !key_ready_i && key_share_o);

endmodule

bind dpk_cmp dpk_cov_cmp u_cov_cmp (.*);
