module dpk_cov_kat
  import dpk_pkg::*;
(
    input logic        clk_i,
    input logic        job_start,
    input logic [63:0] job_param_w2,
    input logic [63:0] job_param_w3,
    input logic        record_written,
    input logic [63:0] record_w0,
    input logic [7:0]  record_opcode,
    input logic        record_flag,
    input logic        record_ka,
    input logic        record_ks_std,
    input logic        lock_in_job,
    input logic        abort_in_read,
    input logic        alarm_in_read
);

  logic [7:0] status;
  logic supplied_ok;
  logic supplied_desc;

  assign status = record_w0[39:32];
  assign supplied_ok = record_written && record_flag && status == 8'(StOk);
  assign supplied_desc = record_written && record_flag && status == 8'(StDesc);

  // supplied jobs run to their end, by operation and key schedule
  cov_supplied_keygen_first :
  cover property (@(posedge clk_i) supplied_ok && record_opcode == 8'(OpKeygen) && !record_ks_std);
  cov_supplied_keygen_std :
  cover property (@(posedge clk_i) supplied_ok && record_opcode == 8'(OpKeygen) && record_ks_std);
  cov_supplied_encaps :
  cover property (@(posedge clk_i) supplied_ok && record_opcode == 8'(OpEncaps));

  // DESC for a context without the mode, and for a decapsulation with it
  cov_desc_ka_clear :
  cover property (@(posedge clk_i) supplied_desc && !record_ka && record_opcode != 8'(OpDecaps));
  cov_desc_supplied_decaps :
  cover property (@(posedge clk_i) supplied_desc && record_ka && record_opcode == 8'(OpDecaps));

  cov_record_supplied : cover property (@(posedge clk_i) record_written && record_w0[52]);

  cov_lock_in_supplied_job : cover property (@(posedge clk_i) lock_in_job);
  cov_abort_in_supplied_read : cover property (@(posedge clk_i) abort_in_read);
  cov_alarm_in_supplied_read : cover property (@(posedge clk_i) alarm_in_read);

  // each conformance field set in a job that passed its admission checks
  cov_field_sigma_bytes : cover property (@(posedge clk_i) job_start && job_param_w2[45:40] != '0);
  cov_field_ks_std : cover property (@(posedge clk_i) job_start && job_param_w2[48]);
  cov_field_fw_be : cover property (@(posedge clk_i) job_start && job_param_w2[49]);
  cov_field_fw_chunk : cover property (@(posedge clk_i) job_start && job_param_w2[50]);
  cov_field_fwr_pad : cover property (@(posedge clk_i) job_start && job_param_w2[51]);
  cov_field_hash_sha3 : cover property (@(posedge clk_i) job_start && job_param_w3[44:40] != '0);
  cov_field_hash_rate72 : cover property (@(posedge clk_i) job_start && job_param_w3[52:48] != '0);

endmodule

bind tb_dpk_top dpk_cov_kat u_cov_kat (
    .clk_i         (clk),
    .job_start     (kat_start_event),
    .job_param_w2  (kat_fetched_param[2]),
    .job_param_w3  (kat_fetched_param[3]),
    .record_written(kat_record_event),
    .record_w0     (kat_record_w0),
    .record_opcode (kat_record_opcode),
    .record_flag   (kat_record_flag),
    .record_ka     (kat_record_ka),
    .record_ks_std (kat_record_ks_std),
    .lock_in_job   (kat_lock_event),
    .abort_in_read (kat_abort_event),
    .alarm_in_read (kat_alarm_event)
);
