module dpk_cov_mul_ctrl
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic                  clk_i,
    input logic                  hide_load,
    input logic [      PosW-1:0] t1,
    input logic [WordCountW-1:0] m,
    input logic [     StepW-1:0] t2_sum
);

  // a hidden chunk that starts at its last word, its second segment wrapping to the front
  cov_t1_last_wrap :
  cover property (@(posedge clk_i) hide_load && (StepW'(t1) == StepW'(m) - StepW'(1))
                  && (t2_sum >= StepW'(m)));

endmodule

bind dpk_mul_ctrl dpk_cov_mul_ctrl u_cov_mul_ctrl (
    .clk_i    (clk_i),
    .hide_load(seq_mul_en_i && (state_q == CtrlLoad) && hide_q),
    .t1       (t1_q),
    .m        (m_q),
    .t2_sum   (t2_sum)
);
