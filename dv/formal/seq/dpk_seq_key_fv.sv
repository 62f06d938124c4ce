module dpk_seq_key_fv
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
#(
    parameter int unsigned ZeroWords  = 4,
    parameter int unsigned ResetWords = 8
) (
    input logic                           clk_i,
    input logic                           alarm_in,
    input logic                           start_in,
    input dpk_desc_t                      desc_in,
    input dpk_param_t                     param_in,
    input logic          [      CtxW-1:0] ctx_in,
    input logic                           abort_in,
    input dpk_unit_vec_t                  done_in,
    input logic                           prng_ready_in,
    input logic                           prng_err_in,
    input logic          [PrngCountW-1:0] prng_left_in,
    input logic                           dma_ready_in,
    input logic                           dma_done_in,
    input logic          [           1:0] dma_err_in,
    input logic                           key_ok_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic host_done, host_ready, reseed, boundary, dma_valid;
  logic zero, flush, zero_all, dma_gate_next;
  logic [CtAddrW-1:0] zero_addr;
  logic [MaxLanes-1:0] lane_gate;
  dpk_status_e status;
  dpk_param_t param;
  dpk_unit_vec_t unit_en, unit_start, unit_clear, unit_gate;
  dpk_keccak_cmd_t keccak_cmd;
  dpk_samp_cmd_t samp_cmd;
  dpk_mul_cmd_t mul_cmd;
  dpk_rm_cmd_t rm_cmd;
  dpk_rs_cmd_t rs_cmd;
  dpk_cmp_cmd_t cmp_cmd;
  dpk_draw_cmd_t draw_cmd;
  dpk_dma_cmd_t dma_cmd;
  dpk_route_cfg_t route_cfg;

  dpk_seq #(
      .ZeroWords (ZeroWords),
      .ResetWords(ResetWords)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alarm_i              (alarm_in),
      .host_seq_start_i     (start_in),
      .host_seq_desc_i      (desc_in),
      .host_seq_param_i     (param_in),
      .host_seq_ctx_i       (ctx_in),
      .host_seq_abort_i     (abort_in),
      .seq_host_done_o      (host_done),
      .seq_host_status_o    (status),
      .seq_host_ready_o     (host_ready),
      .seq_all_param_o      (param),
      .seq_all_en_o         (unit_en),
      .seq_all_start_o      (unit_start),
      .seq_all_clear_o      (unit_clear),
      .all_seq_done_i       (done_in),
      .seq_keccak_cmd_o     (keccak_cmd),
      .seq_samp_cmd_o       (samp_cmd),
      .seq_mul_cmd_o        (mul_cmd),
      .seq_rm_cmd_o         (rm_cmd),
      .seq_rs_cmd_o         (rs_cmd),
      .seq_cmp_cmd_o        (cmp_cmd),
      .cmp_seq_key_ok_i     (key_ok_in),
      .seq_prng_draw_cmd_o  (draw_cmd),
      .seq_all_gate_o       (unit_gate),
      .seq_mul_lane_gate_o  (lane_gate),
      .seq_dma_gate_next_o  (dma_gate_next),
      .seq_prng_reseed_o    (reseed),
      .prng_seq_ready_i     (prng_ready_in),
      .seq_prng_boundary_o  (boundary),
      .prng_seq_err_i       (prng_err_in),
      .prng_seq_left_i      (prng_left_in),
      .seq_dma_cmd_valid_o  (dma_valid),
      .seq_dma_cmd_o        (dma_cmd),
      .dma_seq_cmd_ready_i  (dma_ready_in),
      .dma_seq_done_i       (dma_done_in),
      .dma_seq_err_i        (dma_err_in),
      .seq_route_cfg_o      (route_cfg),
      .seq_route_zero_o     (zero),
      .seq_route_flush_o    (flush),
      .seq_route_zero_all_o (zero_all),
      .seq_route_zero_addr_o(zero_addr)
  );

  // the host starts a job only when the sequencer is ready
  always @(*) begin
    if (rst_ni && start_in) assume (host_ready);
  end

  // a running step that could write a ram, as in the sweep proof
  localparam dpk_unit_vec_t WriterUnits = (dpk_unit_vec_t'(1) << UnitConv)
      | (dpk_unit_vec_t'(1) << UnitSamp) | (dpk_unit_vec_t'(1) << UnitMul)
      | (dpk_unit_vec_t'(1) << UnitRm) | (dpk_unit_vec_t'(1) << UnitRs);

  logic admit, ram_write, route_writes;
  dpk_unit_vec_t unit_run;

  assign admit = start_in && host_ready;
  assign unit_run = unit_en & ~unit_clear;
  assign route_writes = (route_cfg.scratch_src != SrcNone) || route_cfg.dense_from_samp
      || route_cfg.dense_from_dma || route_cfg.dense_from_ct || route_cfg.ct_from_dma
      || route_cfg.acc_xor;
  assign ram_write = u_dut.in_step && !zero
      && (((unit_run & WriterUnits) != '0) || (unit_run[UnitRoute] && route_writes));

  // the compare unit's commands and clears, and those of the units a key write passes through
  logic cmp_start, cmp_clear, dma_clear, route_clear, route_start, key_give, key_write;

  assign cmp_start = unit_en[UnitCmp] && unit_start[UnitCmp] && !unit_clear[UnitCmp];
  assign cmp_clear = unit_en[UnitCmp] && unit_clear[UnitCmp];
  assign dma_clear = unit_en[UnitDma] && unit_clear[UnitDma];
  assign route_clear = unit_en[UnitRoute] && unit_clear[UnitRoute];
  assign route_start = unit_en[UnitRoute] && unit_start[UnitRoute] && !unit_clear[UnitRoute];
  assign key_write = cmp_start && cmp_cmd.mode == CmpKeyWrite;
  assign key_give = cmp_start && (cmp_cmd.mode == CmpKeyWrite || cmp_cmd.mode == CmpKeyOut);

  // What the job has done since its admission: every address zeroed since the last ram write,
  // dpk_cmp cleared, the key selected, and a key given out and not yet cleared from the units it
  // passed through.
  logic [ZeroWords-1:0] swept_q;
  logic decaps_q, in_job_q, cmp_cleared_q, selected_q, cmp_key_q, dma_key_q, route_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q       <= '0;
      decaps_q      <= 1'b0;
      in_job_q      <= 1'b0;
      cmp_cleared_q <= 1'b0;
      selected_q    <= 1'b0;
      cmp_key_q     <= 1'b0;
      dma_key_q     <= 1'b0;
      route_key_q   <= 1'b0;
    end else begin
      for (int a = 0; a < int'(ZeroWords); a++) begin
        if (admit || ram_write) swept_q[a] <= 1'b0;
        else if (zero && zero_addr == CtAddrW'(a)) swept_q[a] <= 1'b1;
      end
      if (admit) begin
        decaps_q      <= desc_in.opcode == OpDecaps;
        in_job_q      <= 1'b1;
        cmp_cleared_q <= 1'b0;
        selected_q    <= 1'b0;
      end else begin
        if (host_done) in_job_q <= 1'b0;
        if (cmp_clear) cmp_cleared_q <= 1'b1;
        if (cmp_start && cmp_cmd.mode == CmpSelect) selected_q <= 1'b1;
      end
      if (cmp_clear) cmp_key_q <= 1'b0;
      else if (key_give) cmp_key_q <= 1'b1;
      if (dma_clear) dma_key_q <= 1'b0;
      else if (key_write) dma_key_q <= 1'b1;
      if (route_clear) route_key_q <= 1'b0;
      else if (key_write) route_key_q <= 1'b1;
    end
  end

  // cmp_seq_key_ok_i as it stood when the coming step was read from the program, carried along
  // as that step starts
  logic ok_next_q, ok_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_next_q <= 1'b0;
      ok_step_q <= 1'b0;
    end else begin
      if (u_dut.rom_load) ok_next_q <= key_ok_in;
      if (u_dut.step_load) ok_step_q <= ok_next_q;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // the key steps of decapsulation run only when dpk_cmp showed exactly one complete select
      // as they came up; an encapsulation writes its key from the scratch
      if (key_give) assert (ok_step_q);
      if (decaps_q && dma_valid && dma_cmd.key) assert (ok_step_q);

      // dpk_cmp is cleared in every job before its first command
      if (cmp_start) assert (in_job_q && cmp_cleared_q);

      // the key leaves dpk_cmp only after the select and once every ram address has been zeroed
      // since the last step that wrote one
      if (key_give) assert (decaps_q && selected_q && &swept_q);

      // no step of decapsulation routes the scratch into dpk_cmp or loads its key from there
      if (decaps_q && cmp_start) assert (cmp_cmd.mode != CmpKeyLoad);
      if (decaps_q && (cmp_start || route_start)) assert (!route_cfg.scratch_to_cmp);

      // no key is left in dpk_cmp, the dma or the route when the job ends
      if (host_done) assert (!cmp_key_q && !dma_key_q && !route_key_q);
    end
  end

  // a key written out and a key port step of decapsulation, and the end of such a job
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (key_write);
      cover (key_give && cmp_cmd.mode == CmpKeyOut);
      cover (host_done && decaps_q && selected_q);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{host_ready, status, reseed, boundary, flush, zero_all, param, unit_gate,
                            lane_gate, dma_gate_next, keccak_cmd, samp_cmd, mul_cmd, rm_cmd, rs_cmd,
                            draw_cmd, dma_cmd};

endmodule
