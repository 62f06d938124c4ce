module dpk_cov_samp (
    input logic clk_i,
    input logic exhausted
);

  // duplicates have used up every stored sample of a squeezed block before the vector is full
  cov_block_exhausted : cover property (@(posedge clk_i) exhausted);

endmodule

bind dpk_samp dpk_cov_samp u_cov_samp (
    .clk_i    (clk_i),
    .exhausted(ctrl_en && !samp_clear && (state_q == StPlan) && !word_mode_q && (wp_q != final_end)
               && (wp_q != vec_end_q) && !((avail < needed) && (sp_q <= fill_limit))
               && (avail == '0))
);
