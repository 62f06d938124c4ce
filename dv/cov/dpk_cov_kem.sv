module dpk_cov_kem
  import dpk_pkg::*;
(
    input logic        clk_i,
    input int unsigned tamper_class,
    input logic        record_written,
    input dpk_status_e record_status
);

  // decapsulations of each tampered ciphertext, numbered as in the rejection test, that end in a record
  logic done_ok;
  assign done_ok = record_written && (record_status == StOk);

  cov_tamper_u_last_bit : cover property (@(posedge clk_i) done_ok && tamper_class == 1);
  cov_tamper_v_last_bit : cover property (@(posedge clk_i) done_ok && tamper_class == 2);
  cov_tamper_salt : cover property (@(posedge clk_i) done_ok && tamper_class == 3);
  cov_tamper_u_padding : cover property (@(posedge clk_i) done_ok && tamper_class == 4);
  cov_tamper_v_beyond_radius : cover property (@(posedge clk_i) done_ok && tamper_class == 5);
  cov_tamper_u_message : cover property (@(posedge clk_i) done_ok && tamper_class == 6);

endmodule

bind tb_dpk_top dpk_cov_kem u_cov_kem (
    .clk_i         (clk),
    .tamper_class  (kem_tamper_class),
    .record_written(dut.u_host.u_job.job_regs_event_o.cpl_written),
    .record_status (dut.u_host.u_job.job_regs_event_o.status)
);
