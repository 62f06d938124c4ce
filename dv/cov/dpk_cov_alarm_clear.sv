module dpk_cov_alarm_clear (
    input logic       clk_i,
    input logic [4:0] state_q,
    input logic       alarm_i,
    input logic       alarm_seen_q,
    input logic       job_q,
    input logic       sweep_all_q
);

  localparam logic [4:0] StateClear = 5'd7;
  localparam logic [4:0] StateSweep = 5'd8;
  localparam logic [4:0] StateFlush = 5'd11;

  // the synchronized alarm rises in the zeroization at the end of a job
  logic seen;
  assign seen = alarm_i && !alarm_seen_q && job_q;

  cov_alarm_in_end_clear :
  cover property (@(posedge clk_i) seen && state_q == StateClear && !sweep_all_q);
  cov_alarm_in_end_sweep :
  cover property (@(posedge clk_i) seen && state_q == StateSweep && !sweep_all_q);
  cov_alarm_in_end_flush :
  cover property (@(posedge clk_i) seen && state_q == StateFlush && !sweep_all_q);

endmodule

bind dpk_seq dpk_cov_alarm_clear u_cov_alarm_clear (
    .clk_i       (clk_i),
    .state_q     (5'(state_q)),
    .alarm_i     (alarm_i),
    .alarm_seen_q(alarm_seen_q),
    .job_q       (job_q),
    .sweep_all_q (sweep_all_q)
);
