module dpk_cov_host
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic                              clk_i,
    input dpk_host_event_t                   job_event,
    input dpk_host_ctx_t   [NumCtx-1:0] ctx_state
);

  // status of every completion record written
  logic [4:0] record_status;
  assign record_status = job_event.cpl_written ? {1'b1, 4'(job_event.status)} : '0;

  covergroup cg_record @(posedge clk_i);
    status: coverpoint record_status {
      bins ok = {{1'b1, 4'(StOk)}};
      bins desc = {{1'b1, 4'(StDesc)}};
      bins param = {{1'b1, 4'(StParam)}};
      bins window = {{1'b1, 4'(StWindow)}};
      bins bus = {{1'b1, 4'(StBus)}};
      bins entropy = {{1'b1, 4'(StEntropy)}};
      bins abort = {{1'b1, 4'(StAbort)}};
      bins alarm = {{1'b1, 4'(StAlarm)}};
      bins key = {{1'b1, 4'(StKey)}};
    }
  endgroup

  cg_record u_cg_record = new();

  // a ring is full when advancing its producer index would reach the consumer index
  logic desc_full, cpl_full;

  always_comb begin
    desc_full = 1'b0;
    cpl_full  = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_state[c].desc_size >= 2
          && ring_next(ctx_state[c].desc_tail, ctx_state[c].desc_size) == ctx_state[c].desc_head)
        desc_full = 1'b1;
      if (ctx_state[c].cpl_size >= 2
          && ring_next(ctx_state[c].cpl_tail, ctx_state[c].cpl_size) == ctx_state[c].cpl_head)
        cpl_full = 1'b1;
    end
  end

  cov_desc_ring_full : cover property (@(posedge clk_i) desc_full);
  cov_cpl_ring_full : cover property (@(posedge clk_i) cpl_full);

endmodule

bind dpk_host dpk_cov_host u_cov_host (
    .clk_i    (clk_i),
    .job_event(u_job.job_regs_event_o),
    .ctx_state(u_regs.ctx_state)
);
