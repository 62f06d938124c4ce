module dpk_fv_reset (
    input  logic clk_i,
    output logic rst_no
);

  // reset for the first cycle only; the proof starts from the declared value of the flag, which
  // only the formal tools honour
  /* verilator lint_off PROCASSINIT */
  logic reset_done = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) reset_done <= 1'b1;

  assign rst_no = reset_done;

endmodule
