module dpk_cov_alarm_edges (
    input logic clk_i,
    input logic before_request,
    input logic in_fetch,
    input logic after_fetch,
    input logic pulse_idle,
    input logic pulse_in_job
);

  // alarm rises against the doorbell and the descriptor fetch
  cov_alarm_before_request : cover property (@(posedge clk_i) before_request);
  cov_alarm_in_fetch : cover property (@(posedge clk_i) in_fetch);
  cov_alarm_after_fetch : cover property (@(posedge clk_i) after_fetch);

  // pulses that no rising edge sampled
  cov_alarm_pulse_idle : cover property (@(posedge clk_i) pulse_idle);
  cov_alarm_pulse_in_job : cover property (@(posedge clk_i) pulse_in_job);

endmodule

bind tb_dpk_top dpk_cov_alarm_edges u_cov_alarm_edges (
    .clk_i         (clk),
    .before_request(edge_before_request_event),
    .in_fetch      (edge_in_fetch_event),
    .after_fetch   (edge_after_fetch_event),
    .pulse_idle    (edge_pulse_idle_event),
    .pulse_in_job  (edge_pulse_job_event)
);
