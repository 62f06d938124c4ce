module dpk_cov_dma (
    input logic clk_i,
    input logic rst_ni,
    input logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic m_axi_rvalid_i,
    input logic m_axi_rready_o,
    input logic m_axi_rlast_i
);

  int unsigned reads = 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reads <= 0;
    else
      reads <= reads + 32'(m_axi_arvalid_o && m_axi_arready_i)
          - 32'(m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i);
  end

  cov_reads_8 : cover property (@(posedge clk_i) reads == 8);

endmodule

bind dpk_dma dpk_cov_dma u_cov_dma (.*);
