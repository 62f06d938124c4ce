module dpk_cov_plan_b (
    input logic clk_i,
    input logic rst_ni,
    input logic entropy_valid,
    input logic entropy_ready,
    input logic in_reseed,
    input logic in_draw,
    input logic in_sweep,
    input logic due_mid_sweep,
    input logic reseed_at_chunk,
    input logic limit_zero_sweep,
    input logic all_busy,
    input logic desc_wrap,
    input logic cpl_wrap
);

  localparam int unsigned LongStall = 256;

  // cycles the block has wanted a word since the last one it took
  int unsigned waited = 0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (entropy_valid && entropy_ready)) waited <= 0;
    else if (entropy_ready && !entropy_valid && waited < LongStall) waited <= waited + 1;
  end

  // a long stall in each step that takes entropy words
  cov_stall_in_reseed : cover property (@(posedge clk_i) waited == LongStall && in_reseed);
  cov_stall_in_draw : cover property (@(posedge clk_i) waited == LongStall && in_draw);
  cov_stall_in_sweep : cover property (@(posedge clk_i) waited == LongStall && in_sweep);

  // reseeds against the chunk boundaries
  cov_reseed_due_mid_sweep : cover property (@(posedge clk_i) due_mid_sweep);
  cov_reseed_at_chunk_boundary : cover property (@(posedge clk_i) reseed_at_chunk);
  cov_reseed_limit_zero : cover property (@(posedge clk_i) limit_zero_sweep);

  // queued key generations
  cov_all_contexts_busy : cover property (@(posedge clk_i) all_busy);
  cov_desc_ring_wrap : cover property (@(posedge clk_i) desc_wrap);
  cov_cpl_ring_wrap : cover property (@(posedge clk_i) cpl_wrap);

endmodule

bind tb_dpk_top dpk_cov_plan_b u_cov_plan_b (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .entropy_valid   (entropy_valid),
    .entropy_ready   (entropy_ready),
    .in_reseed       (stall_in_reseed),
    .in_draw         (stall_in_draw),
    .in_sweep        (stall_in_sweep),
    .due_mid_sweep   (reseed_due_mid_event),
    .reseed_at_chunk (reseed_chunk_event),
    .limit_zero_sweep(reseed_zero_event),
    .all_busy        (queue_all_busy),
    .desc_wrap       (queue_desc_wrap),
    .cpl_wrap        (queue_cpl_wrap)
);
